Design review
=============

The architecture was reviewed before design work started, by reviewers who had only the
requirements and the plan. Each row gives a case that broke the plan, its severity, the
change made and the test or run that covers it. A second set of cases was found later by
reading the plan and the requirements. A row that no test covers says "no test" and gives
the reason. A later review of the repair, power-up and online additions is kept in the same
form.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Two lanes of one controller share a small log. Lane A fails on every read and stops
       on the full log while lane B keeps running, so B's single fail lands among A's
       entries at a place that depends on when the log is drained. The log cannot be
       compared with an unbroken run.
     - high
     - One run clock enable stops every lane, pause counter and scheduler decision
       together. Entries carry the run cycle of their compare, and each controller writes
       its log in (stamp, macro) order.
     - suite ``log_stop`` (several failing lanes drained at random times, compared entry by
       entry with the model) and the Murphi models ``dv/protocol/fail_path.m`` and
       ``dv/protocol/lane_pipe.m`` (``make model``)
   * - With walking backgrounds over several passes, the last reads of a pass reach the
       compare after the walking position has moved on, so a good macro fails at every
       pass boundary.
     - high
     - The tag that follows each operation carries background and walking position, and
       log fields come from the tag.
     - suite ``programs`` (walking 1 and walking 0 over several passes on good and faulty
       macros at read latency 1 and 2)
   * - Soft repair gives spare row 0 to row 10. A retest then needs a spare row for row 40,
       and the analyzer hands out spare row 0 again and calls the macro repairable.
     - high
     - At run start the analyzer loads the spares already in use and allocates only free
       ones.
     - suite ``bira``, test ``fail_in_a_spare_in_use``, and suite ``repair``, tests
       ``wafer_sort_flow`` (retest after soft repair) and
       ``second_insertion_adds_blank_records``
   * - A mode without logging dropped miscompares, which breaks the rule that every
       miscompare is logged.
     - medium
     - Every run logs. The power-up run raises the safety error line at the first fail so
       that the log can be drained over APB.
     - suite ``powerup``, tests ``powerup_run_after_power_on`` (log compared with the model)
       and ``fault_at_powerup``
   * - A system reset while ``tck`` is parked drops the acknowledge that the TCK side is
       waiting for, and the TAP side hangs.
     - high
     - A system side that leaves reset with a request already high acknowledges it with
       ABORTED and does not perform it. Each side waits for the other's level to return
       low after its own reset.
     - unit bench ``dv/unit/access``, tests ``test_rst_cut_tck_running`` and
       ``test_rst_cut_tck_parked`` (``rst_n`` in mid-transfer) and ``test_access_after_reset``,
       and suite ``resets``
   * - With transparent reads running ahead of writes, a coupling fault from word p to
       word p + 1 is excited after the victim was read and then overwritten.
     - high
     - A prediction pass copies the window into a buffer, and the transparent March runs
       in strict order with each read and write back to back.
     - suite ``online``, test ``windows_with_faults`` (coupling faults between words of a
       window among every fault family)
   * - A reset of the test logic alone during an online window leaves part of the window
       complemented while the owner keeps running.
     - high
     - The online engine and its buffer are not reset by ``rst_n``. The engine restores the
       window before it releases it.
     - suite ``online``, test ``resets_in_each_element``
   * - First-fit by test length on a mix of two long light macros and many heavy ones
       finishes at 1.5 times the lower bound.
     - high
     - The table generator computes a start rank for the reset budget by simulating the
       start rule, and the power-up run starts macros in rank order.
     - suite ``powerup``, test ``powerup_run_after_power_on`` (the 32-macro mix at 1.069
       times its lower bound), and the generator's own check of every table
   * - Fail FIFOs sized for every read in flight come to about 200,000 flops at full size.
     - medium
     - Reads in flight stop with the run clock, so a FIFO only covers the stop latency and
       is as wide as its own macro.
     - full-table synthesis (``make synth``, area by unit in ``syn/README.rst``)
   * - The analyzer's must-repair cascade does not fit one cycle at 425 MHz.
     - high
     - A stage outside the loop extracts the failing columns, the loop makes one
       allocation per cycle, and an input queue absorbs the cascade.
     - unit bench ``dv/unit/bira``, test ``must_repair_cascades`` (cascades at one fail per
       cycle, queue bound asserted), suite ``bira``, test ``must_repair_rows_and_columns``,
       and ``make synth``
   * - Collars inside one central block need about 121,000 ports and route every
       functional access through the block twice.
     - medium
     - Each macro has a wrapper placed beside it that holds the collar and the lane, and
       meets the hub on a narrow link.
     - full-table elaboration (``make lint``, ``make elab``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Two lanes of one controller fail on every read of the final element. Their fail
       FIFOs fill and the run clock stops. If FIFO pops and the merge moved only in run
       cycles, draining the log would never let them move again, and the run would hang.
     - high
     - Slots, merges, credits, FIFO pops and log writes move on every ``clk`` cycle. Only
       issue, compare and FIFO pushes wait for run cycles.
     - suite ``review``, test ``dense_fails_fill_lane_fifos`` (two lanes failing on every
       r0 read with a log of four entries, compared entry by entry with the model)
   * - A reset of the test logic alone in the safety build restarts the power-up test and
       overwrites memories whose owners are running.
     - high
     - The power-up test starts only on controllers whose functional reset was also
       asserted (specification rule, safety build).
     - suite ``powerup``, tests ``rst_n_alone_keeps_owners_running`` and
       ``func_rst_n_then_rst_n``
   * - One controller held in functional reset zeroes the repair chain for every segment
       behind it, so other controllers load no repair.
     - high
     - Shift stages are reset by ``rst_n`` only. ``func_rst_n[c]`` clears the update stage
       and the loaded flag and starts a reload of that controller's segments
       (specification rule).
     - suite ``repair``, tests ``func_rst_held_through_the_power_on_load`` and
       ``func_rst_pulsed_in_a_load``, and unit bench ``dv/unit/repair``
   * - A macro waiting for its turn in the power-up run is open to its owner, which writes
       boot data that the test later overwrites.
     - high
     - A selected macro is stalled from the start of the run (pending included) until its
       own test has finished. For the power-up run the stall holds from reset.
     - software runs: suite ``review``, test ``pending_macros_stalled_from_start``, and
       suite ``functional``; power-up: suite ``powerup``, test
       ``functional_write_held_until_tested``
   * - A functional reset in the middle of an online window resets the window buffer and
       leaves complemented words in the memory.
     - high
     - A functional reset during a window is an abort request. The owner stays stalled
       while the window is restored from the buffer (specification rule).
     - suite ``online``, test ``resets_in_each_element``
   * - A fail in a spare column already in use is called unrepairable although a free
       spare row covers it.
     - medium
     - A fail in a used spare column needs a free spare row, and a fail in a used spare
       row a free spare column. The macro is unrepairable only when no free spare covers
       it (specification rule).
     - suite ``bira``, test ``fail_in_a_spare_in_use``

Review of the run protocol
--------------------------

The run protocol as built (stamps at the compare, credits and marks on the link, merges on
every ``clk`` cycle, the stop rule, weight returns and abort) was reviewed later by working
cases through the specification and the interfaces between the units and confirming them in
a small bench of the real scheduler, controllers and wrappers, which is not kept in the
repository.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - ABORT, then START within about 2L ``clk`` cycles (possible when ``clk`` is far slower
       than ``tck``, and through the APB port of the safety build). Fail words that the
       wrappers sent before they saw the abort land in the new run's slots and are logged
       as the new run's entries, and their credits lift a wrapper's credit count above two,
       which can wrap it to zero and hang the run or repeat an entry.
     - high
     - After an abort the scheduler holds the run active and the controllers clearing
       their slots for 2L + 4 ``clk`` cycles, so stale words are dropped and no credit is
       returned for them. START in that time is refused with ``RUN_ACTIVE``.
     - suite ``apb``, test ``start_right_after_abort``, which reaches the window through
       the APB port. Suite ``run_control``, test ``start_right_after_abort`` (``tck`` far
       faster than ``clk``), restarts as early as the TAP allows but does not reach the
       window, because the bridge handshake alone puts more than 2L ``clk`` cycles between
       two accesses. The case was first run in the review bench with START three ``clk``
       cycles after ABORT at several points of a failing element.

Review of the repair, power-up and online additions
---------------------------------------------------

The specification of the analyzer, the repair chain, the power-up run, the fault report
and the online window was reviewed before their RTL was written, by working cases
through it with the existing run protocol. The cases below changed the specification.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The analyzer searches for its verdict after the lane has finished. If the lane's
       finish waited for the verdict, every run cycle after it would move and the run
       cycle count of a macro with spares would depend on the analyzer's pipeline.
     - medium
     - The lane finishes as before, the search runs on ``clk`` once the run clock has
       stopped, and ``ctrl_done`` waits for the verdict of every selected macro.
     - suite ``cycles``, test ``march_cm_cycle_target_with_spares`` (two macros with two
       spare rows and columns whose last read fails, figures in ``README.rst``), and unit
       bench ``dv/unit/bira``, test ``fail_on_last_read`` (latency of the verdict)
   * - ``func_rst_n[c]`` held low through the power-on load. Its segments cannot be loaded
       while their update stages are in reset, so a fuse controller that repeats the
       load until every segment is loaded stays busy, refuses every START and holds the
       power-up run of every other controller.
     - high
     - A load updates only segments out of functional reset, and is repeated only while
       a segment of a controller out of functional reset is not loaded. The end of
       ``func_rst_n[c]`` starts the load of controller c.
     - suite ``repair``, test ``func_rst_held_through_the_power_on_load``
   * - A controller due for its power-up test is still in functional reset. Testing its
       macros would test them without their repair, and waiting for it would hold every
       other controller's macros stalled.
     - high
     - The power-up run takes only due controllers out of functional reset. A controller
       still in reset stays due for a later power-up run. START is refused only while a
       power-up run is waiting to start.
     - suite ``powerup``, tests ``held_controllers_stay_out``, ``start_while_due`` and
       ``start_while_held_in_reset``
   * - START while an online window is open. A scheduler that holds only run cycle 0
       would still put the collar into test mode at the run's clear, so the macro pins
       would have two drivers.
     - high
     - A run accepted while a window is open puts no macro into test mode until every
       window has been released. A macro is never in test mode and in a window at once,
       which the collar's checker asserts.
     - suite ``online``, test ``start_and_abort_during_window``, and the collar's checker
       ``gmb_collar_chk``, bound in every top-level suite
   * - ``func_rst_n[c]`` clears the repair of controller c's macros. The online engine
       then opens a window on an unrepaired macro and reports a signature mismatch in a
       row that is repaired in normal operation.
     - medium
     - No window is requested on a macro whose repair is not loaded or that is held for
       its power-up test.
     - suite ``online``, tests ``withdrawn_requests`` (a ``func_rst_n`` before the grant),
       ``no_window_while_repair_unloaded`` and ``no_window_while_held_for_powerup``
   * - A soft repair while owners run changes what an owner reads from a repaired row.
     - low
     - The specification restricts SOFT_REPAIR and LOAD to idle owners. Not enforced by
       the block.
     - no test, because the block does not enforce the usage rule
   * - A fail inside a spare already in use (soft repair of row 10, then a retest that
       finds row 40 failing and a fail in the spare row itself).
     - high
     - The analyzer reads the spares in use at START, allocates only free ones, and
       covers a fail in a used spare row only with a free spare column.
     - suite ``bira``, test ``fail_in_a_spare_in_use``, and unit bench ``dv/unit/bira``,
       test ``spares_in_use``
   * - A read in a window ahead of the preceding write hides a coupling fault from one
       word of the window to the next.
     - high
     - Strict March order with each read and its write back to back, write data from the
       window buffer.
     - suite ``online``, test ``windows_with_faults``
   * - ``rst_n`` alone or ``func_rst_n[c]`` alone in each element of a window.
     - high
     - The window state is reset only when both are asserted. Either alone makes the
       engine write back every word it has written, then release the window.
     - suite ``online``, tests ``resets_in_each_element`` and ``reset_at_window_start``

Closure review
--------------

The plan for closing 425 MHz, the layout build and the last weaknesses was reviewed before
its RTL was written, by working its cases through the specification and the run protocol.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The online engine samples its settings only when it requests a window, so a START is
       accepted while a request waits. The owner then grants a window on a macro that is
       already in test mode, and the run clock stops for up to 16W + 32 cycles, past
       10N + 32.
     - high
     - ``ENABLE`` and the run level reach the engine every cycle through synchronizers on
       its own reset and withdraw a request not yet granted. Only the multi-bit settings are
       registered, when the engine takes a window. The engine reports busy while a window is
       requested or open and, while enabled, until it has seen the run, so a START is held
       for three cycles and no window opens while a macro is in test mode.
     - unit bench ``dv/unit/online``, tests ``start`` and ``settings`` at link stages 0 to 3,
       and suite ``online``, tests ``start_while_request_waits`` and
       ``rst_n_during_settings_writes``
   * - An analyzer loop that decides once per two ``clk`` overflows its queue of
       1 + R + C entries: a bit line already covered by a new spare column fails on every
       cycle of a row-fast element.
     - high
     - The loop keeps one head per ``clk``. Its table summaries are registers updated with
       each table write, and the queue has a registered head in front of a ring, so a pop
       only moves a pointer.
     - unit bench ``dv/unit/bira``, test ``covered_line_every_cycle``, the queue bound in
       ``gmb_bira_chk`` and its proof in ``make formal`` at every spare count of 0 to 2
   * - The March C- target keeps 4 cycles of slack with the analyzer's verdict, and the
       worst end of run (the last reads forcing must-repair allocations of every spare) was
       not measured.
     - medium
     - The end-of-run latency is a formula in the specification (verdict at t + 5 + Q).
       The lane's fail credits first stopped the run clock for five cycles when the last
       four reads failed back to back, one cycle past the target. With the credit pool the
       case meets it.
     - suite ``cycles_end``, tests ``march_cm_cycle_target_must_repair_at_end`` and
       ``march_cm_cycle_target_last_16_reads_failing`` (668 of 672 ``clk`` cycles at
       N = 64), and unit bench ``dv/unit/bira``, tests ``worst_end_of_run`` and
       ``last_reads_must_repair``
   * - The loop formed its must-repair scan from the summary registers in the decision
       cycle: the fatal, must-repair row and must-repair column flags and their picks, then
       the action, then the table's next state. With the full table the analyzer missed
       the 100 ps margin by 121 ps and 85 ps at seeds 0 and 1.
     - high
     - The fatal entries, must-repair rows and must-repair list positions are registers
       formed from the table's next state, so the decision only picks among flops. A fail
       in a spare row in use with more bits than spare columns ends the run beside an
       insert that writes nothing, so the action waits for no overflow count. The loop
       still takes one head per ``clk`` and makes the same decisions in the same cycles.
     - unit bench ``dv/unit/bira`` (the registered scan compared with the table in every
       cycle, verdicts against the model), suite ``cycles_end`` (668 of 672 ``clk`` cycles
       at N = 64 and 10,268 of 10,272 at N = 1,024) and ``make synth`` of the production
       top. The analyzer group ends at 310, 379 and 257 ps on the ``bira`` table
       and 416, 525 and 481 ps on the ``ctrl1`` table at seeds 0, 1 and 2, against 287,
       133 and 351 ps and 283, 212 and 323 ps before. Its worst path now runs from the
       lane's compare stage through the encoder into the next head's matches at five of the
       six runs. The analyzer group's slack on the full table at seeds 0, 1 and 2 of both
       tops is in ``syn/README.rst`` (``make synth``).
   * - The arms of the loop that declare a must-repair unrepairable, at the queue head and
       from the scan, and the fatal scan result while a fail waits, were reached by no test,
       and whether they could be reached was not known.
     - medium
     - Each arm was worked through. A head that falls through to the scan is no
       must-repair, so it leaves a free row and a free column, and without a free column
       every live entry is found as fatal or as a must-repair row before any column. The
       scan's arms for a missing spare while a head waits, and for a must-repair column
       without a free column, cannot be reached and were removed.
     - unit bench ``dv/unit/bira``, test ``unrepairable_arms`` (directed runs into each
       remaining arm, its cycles counted, the verdict against the model's exhaustive
       search), checks of both facts in every cycle of the bench, and suite ``bira`` at the
       top level (tests ``must_repair_row_with_no_spare_row``,
       ``must_repair_row_after_the_last_spare_row``,
       ``must_repair_column_with_no_spare_column``,
       ``must_repair_column_after_the_last_spare_column``,
       ``must_repair_beyond_the_spares_with_fails_waiting`` and
       ``must_repair_with_the_spares_of_its_kind_in_use``, each with a repairable near miss,
       log and verdict against the model)
   * - Registering the fail slots' pop makes the merge name a lane whose head was just
       popped, so one entry is written twice and its credit returned twice.
     - high
     - The pop is not registered. Each entry stays in its slot behind read and write
       pointers, the group registers its winning lane one-hot and forms its own pops, and
       the log clear is registered one cycle early in every slot, group and merge.
     - suites ``log_stop`` and ``review`` (logs entry by entry against the model) and unit
       bench ``dv/unit/diag_log`` (random runs in every configuration, each log checked
       against the entries sent)
   * - A layout SDC copied from synthesis cuts every asynchronous pin, so recovery and
       removal of the buffered reset tree go untimed and the layout is called met.
     - high
     - The layout SDC cuts asynchronous pins only until the clock tree is built, then cuts
       only the reset ports into their synchronizers and times recovery at the slow corner
       and removal at the fast corner from the synchronizer outputs.
     - ``make pnr``, whose report (``scripts/layout_report.py``) prints the recovery and
       removal slack and the number of asynchronous pins timed (figures in ``README.rst``)
   * - The platform's macros have no write mask, so a repair shell writes whole words, and a
       coupling fault whose aggressor is a bit replaced by a spare column still acts.
     - low
     - None. The specification states it, and the tests leave the case out.
     - no test of the coupling case, which the tests leave out. Unit bench
       ``dv/unit/shell`` checks the whole-word writes at the macro pins.
   * - The platform's macros have no write mask, so a functional write with a partial mask
       to a layout macro changes every bit of the word, which corrupts the owner's data.
     - high
     - The layout top has no ``func_mask`` port, and every functional write stores the whole
       word, as the specification states.
     - suite ``layout``, test ``functional_whole_words``, and unit bench ``dv/unit/shell``

Second closure review
---------------------

The plan for the third timing round, fail credits that cover their round trip and
controllers built from the table was reviewed before its RTL was written, in the same way.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Registered copies of the run enable, clear and abort placed after the link stage
       reach the lane one cycle after the start, program-load and credit fields. A start is
       then seen with the run enable low and ignored, element 0 of the program load is
       dropped, and every run hangs. At ``LINK_STAGES`` = 0 there is no stage to absorb the
       copy at all.
     - high
     - The copies form one registered stage at the end of the whole downlink word in the
       wrapper, so every field takes the same latency, and every figure derived from
       ``LINK_STAGES`` (fail FIFO margin, weight return, abort window, stall, fuse and
       power-up holds) counts that stage.
     - the suites at the link stages that ``doc/known_issues.rst`` lists (Link stages),
       ``fail_margin_l0`` to ``fail_margin_l3`` (``make test-release``) among them, the lane
       unit bench, the fail FIFO proofs at L = 0, 1 and 3 (``make formal``) and
       ``dv/protocol/lane_pipe.m``. Not every suite was run at both L = 0 and L = 3.
   * - A fail credit pool shared by a controller's lanes deadlocks when one lane takes the
       whole pool. Another lane's single fail waits for a credit, its mark holds the merge,
       nothing pops and no credit returns, and draining the log does not help.
     - high
     - Every lane keeps two credits of its own, one for each of its slots at the hub, outside
       the pool, so every lane can always send its head and no lane can starve the merge.
     - ``make model`` (``dv/protocol/fail_path.m``, with the case of one lane failing on
       every read and another failing once, and a deadlock found with the own credits
       removed in a copy), suite ``fail_credit``, test ``one_lane_failing_on_every_read``,
       and the same case in suites ``fail_margin_l0`` to ``fail_margin_l3``. Mutant 34
       (every lane starts a run without its own credits) is killed by suite ``fail_credit``,
       whose first case finds controller 0 not done after 50,048 cycles
       (``python3 scripts/mutants.py run 34``).
   * - Per-lane credits sized to the round trip, 2L + 5 slots of a full fail entry for each
       of 128 lanes, add about 140,000 to 260,000 flops and widen the merge's key select past
       the clock.
     - medium
     - One pool per controller sized to the round trip, lent to one lane at a time, a lane
       that wants it first. Each lane's head and next keys stay in registers, so the merge
       compares are unchanged.
     - ``make synth SYNTH_TABLE=ctrl1``: fail slots 2,707 to 4,357 um2 and pool 796 um2,
       slack 511 ps and 338 ps, the whole top 6.1 % larger
   * - With fewer controllers than eight, a select register (``LOG_SEL``, ``PROG_SEL``,
       ``FAULT_SEL``, ``ONLINE_SEL``) can still name an absent controller. Indexing the
       shorter arrays reads X in simulation and some other controller in the netlist, so a
       program write reports success and is lost, and a log pop misses ``LOG_EMPTY``.
     - high
     - A select write that names an absent controller fails with ``BAD_VALUE`` and keeps its
       old value. Absent controllers' bits in ``RUN_STATUS``, ``CTRL_DONE`` and the safety
       registers read 0, and their ``CTRL_STATUS`` registers are unmapped.
     - suites ``ctrl1``, ``ctrl3``, ``ctrl1_safety`` and ``ctrl3_safety`` (through the TAP
       and over APB), unit bench ``dv/unit/access``, test ``test_regs_three_controllers``
       (the tests of ``test_regs_ctrls.py``)

Timing closure review
---------------------

The redesigns for 425 MHz on the full table (the sequencer's successor table, the
analyzer loop's scan, the register block's areas, the registered window grant, the
scheduler's run enable and the fuse controller's strobes) were reviewed after their RTL
was written, by comparing each changed module except the fuse controller cycle by cycle
with its earlier version under random stimulus and by working the cases below through the
RTL. The comparisons ran in benches that are not kept in the repository. No case broke
the changes. The window grant changes a rule of the specification, and its row says so.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A window grant registered where it enters would be seen a cycle later by the engine
       than by the collar if only one of them took the flop, so the stall could rise on a
       request that the engine had already withdrawn, or miss a window the engine opened.
     - high
     - The engine and every collar each register ``win_gnt`` on the same window reset and
       read the same ``win_req``. A grant counts in the first cycle g in which it is high
       while the request is still high in g + 1, and ``func_stall`` rises in g + 2. A grant
       first high in the last cycle of a request no longer opens the window, and the
       specification's owner rule says so.
     - suite ``online`` (tests ``grants``, ``reset_at_window_start``,
       ``start_while_request_waits``, ``rst_n_during_settings_writes``,
       ``functional_burst_in_window``), suite ``cover_online``, unit bench
       ``dv/unit/online`` and the collar proof (``make formal``), whose grant model reads
       the grant a cycle late
   * - Request registers of the register block that load on any valid request, not on its
       accept, could change under an access still in its execute cycle, or repeat a side
       effect.
     - high
     - Every use of the request registers is gated by the execute valid, each area
       registers its results at the end of the execute cycle, and two blocked cycles follow
       each side effect as before.
     - cycle-by-cycle comparison with the earlier block (2 million cycles each build, no
       difference), unit bench ``dv/unit/access``, suites ``tap_regs``, ``apb``, ``jtag``,
       ``resets``, ``ctrl1``, ``ctrl3``, ``ctrl1_safety`` and ``ctrl3_safety``, and the
       rules of ``gmb_regs_chk`` that all areas execute the same access and at most one
       decodes it
   * - The sequencer's next step, loaded in the start cycle, could come from a stale
       successor table where a start meets an element load, a program has one element or
       only pauses, or the run enable is low in the start or preparation cycle.
     - medium
     - A start has priority over an element load, every new flop is gated by the run
       enable as the preparation flag is, and after each element load the next step equals
       the successor of the loaded element.
     - cycle-by-cycle comparison with the earlier sequencer (4 million cycles at widths 1,
       4 and 144, no difference), unit bench ``dv/unit/issue``, suites ``cycles``,
       ``cycles_long``, ``march``, ``programs`` and ``run_control``
   * - The analyzer's removed scan arms could be reachable after all, and a registered scan
       flag could differ from the table it was formed from.
     - medium
     - None needed. The earlier loop never took the removed arms, and the registered flags
       equal the earlier combinational ones in every cycle.
     - comparison of the analyzer with the earlier loop over 300,000 random runs at each of
       eight spare mixes (no difference), unit bench ``dv/unit/bira``
   * - The scheduler's registered ORs of its pending, charged and due sets, and its weight
       capped before its register, could lag a set or a budget change by a cycle.
     - medium
     - The ORs follow their sets under abort, clear, wait and drain, and the budget is fixed
       during a run. The returned weight relies on the lane's finish reaching the scheduler
       1 to 2L + 1 cycles after it happens, which the comparison assumed and did not check
       against the link RTL.
     - cycle-by-cycle comparison with the earlier scheduler (3 million cycles at
       ``LINK_STAGES`` 1 and 3, no difference), made before the last change, which compares
       each macro's weight with the budget beside the return pick, the assertions of
       ``gmb_scheduler_chk`` that each flag equals its OR, the k-induction proof
       ``gmb_scheduler_flags`` (``make formal``), and suites ``sched``, ``powerup``,
       ``run_control``, ``fail_credit`` and ``fail_margin_l0``
   * - The fuse controller's strobes taken from one register per controller, and the
       record's column flag taken from a register, could reach a segment in another cycle
       than before or name the column flag of another record.
     - medium
     - The strobes reach the segments in the same cycle as before. The column flag loads from
       a register that holds the flag of the record below, and steps are at least two cycles
       apart, so it always names the current record.
     - checker assertion ``record_col_current`` (the register against the table in every
       cycle), unit bench ``dv/unit/repair``, suites ``repair`` and ``repair_stall``

Release 1.0 review
------------------

Two later changes were reviewed after their RTL was written, by working the cases below
through each changed module and its earlier version cycle by cycle: the analyzer's
registered reduced fail, which cut the last path that missed the wire margin of 425 MHz,
and the register areas' shared execute stage with the ``VERSION`` register. No case broke
either change.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A fail held in the analyzer's new stage when the run is cleared, the macro is found
       unrepairable or the lane finishes could be lost, repeated, carried into the next run
       or left out of the search, and the extra cycle could push ``ctrl_done`` past
       10N + 32.
     - medium
     - The stage is flushed with the queue on a clear or an unrepairable verdict, a fail is
       refused in the cycle of a clear, and the search waits for a fail that is staged or
       being accepted. The verdict is ready in t + 5 + Q, which the specification states,
       and ``ctrl_done`` still comes 669 and 10,269 cycles after START with spares, because
       the log and the weight return set it there.
     - unit bench ``dv/unit/bira`` (``fail_on_last_read`` at four cycles), the analyzer
       queue proof with the stage (``make formal``), suites ``cycles_end`` (test
       ``ctrl_done_after_the_verdict_of_the_last_fail``), ``cycles`` and ``bira``
   * - The execute stage shared by the three register areas could change a flop's reset,
       enable or width, and a ``VERSION`` write with a partial strobe or a TAP and an APB
       access in one cycle could report the wrong error or read word.
     - medium
     - Every flop keeps its reset value and enable. The log area's write-data register is
       32 bits where it was seven, and only its low bits are read. A write to ``VERSION``
       fails with ``READ_ONLY`` ahead of ``BAD_VALUE``, and an area that does not hold the
       register adds 0 to the read word.
     - unit bench ``dv/unit/access`` (``test_version``), suites ``tap_regs`` and ``apb``
       (tests ``version_register``), the register response proofs ``gmb_regs_rsp`` and
       ``gmb_access_rsp`` (``make formal``)

Two-port review
---------------

The plan for two-port macros was reviewed before its RTL was written, by working its
cases through the planned collar, lane, program store and scheduler. Each case below is
fixed in the specification. The RTL was then read against the specification, and cases of
the concurrent read at element, direction and pass boundaries, a stop or an abort in the
cycle of a concurrent read, ranges of one and two positions, a single-port lane under
``ALGO`` 3, windows on two-port macros and the charged weight were worked through it cycle
by cycle in benches that are not kept in the repository. No case broke it.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Four two-port macros of weight 25 start together under a budget of 100 with
       ``ALGO`` = 3. Every second run cycle of each lane is a write with a concurrent read,
       so the array accesses reach twice what the budget allows, about 1.5 times on
       average over the middle elements. Supply droop can then fail good macros and turn
       repair verdicts wrong.
     - high
     - A two-port entry carries a second weight, ``weight_concurrent``, which the
       scheduler charges at START when the controller's program has a concurrent read
       (``ALGO`` = 3, or a loaded program that the store flags). The power-up run keeps
       March C- and the plain weights.
     - suite ``two_port_system`` (test ``budget_with_concurrent_reads``: four two-port
       macros of weight 25 under a budget of 100, start times against the model's schedule
       with ``ALGO`` 3, 0 and 2, a loaded program with and without a concurrent read on a
       write), the scheduler checker's charged-weight assertions and the scheduler proof
       ``gmb_scheduler_flags`` (``make formal``), suite ``two_port_powerup`` (the power-up
       run over the two-port mix charges the plain weights)
   * - In a cycle with a write and a concurrent read, an idempotent coupling from p to
       p + 1, or a decoder alias between them, makes the read see the old or the new value
       depending on each model's order of events, so the two models disagree.
     - high
     - The specification states once that the read returns the contents from before the
       edge, for every fault kind, and that the write's effects land after it. The SRAM
       model and the Python memory follow that rule.
     - suite ``two_port`` (test ``neighbour_couplings_and_decoders``, log compared entry by
       entry), suites ``sram_model`` and ``sram_model_2p`` (every fault kind in cycles with a
       write and a read, SRAM model against the Python memory)
   * - A concurrent read of a position that a walking pass has not yet written compares
       the current pass's background with the previous pass's pattern, and logs two
       failing bits per word on a good macro.
     - medium
     - The specification says that any read before the pass's write, a concurrent one
       included, logs what it finds. The built-in two-port program writes every position
       before its first concurrent read.
     - suite ``two_port`` (test ``walking_backgrounds_good``: walking 1 and walking 0 under
       the two-port March C- on good two-port macros log nothing)
   * - The next position of the order was said to share bit lines or word lines with the
       write's position. That fails at the wraps of the order (row-fast at the last row, at
       column mux 1, and in a range of one row).
     - medium
     - The next position is defined by the order alone, and the neighbour claim is limited
       to pairs adjacent inside a column select's run of rows or inside a row.
     - suite ``two_port`` (test ``port_faults``: both port-interaction faults at a wrap and
       inside a run, row-fast and column-fast), the proofs ``gmb_cread_next`` and
       ``gmb_cread_order`` (``make formal``)
   * - A two-port entry on the platform's 64-word register file leaves no room for a spare
       row, so the row repair of both ports is never laid out, and the layout top has no
       functional mask.
     - medium
     - The layout build's fifth entry is a 124 x 62 two-port macro with one spare row and
       two spare columns on the platform's 128 x 64 register-file macro behind a repair
       shell, whose functional writes are whole words as in the other layout entries.
     - ``make pnr`` of the five-entry layout build (every net routed, no DRC violation, no
       negative slack at either corner, figures in ``README.rst``), suite ``layout`` (test
       ``two_port_march_with_faults``) and the shell bench (``unit_shell``, two-port cases)

Two-port closure review
-----------------------

The cases below were found while the two-port work was closed: by the synthesis tool's
design checks on the reduced layout build with five entries, by running every two-port suite
at zero and three link stages, and by synthesis of the full table. The RTL changes that
followed (the fail pool's entry write, the analyzer's fail and candidate stages, the
register stage's write data width, the online slot tables and the layout build's two-port
repair shell) were then read and worked case by case, with benches that are not kept in the
repository: a full pool, an empty pool, abort, clear and ``rst_n`` in mid-run, every value
of the slot index at reset and after either reset in a window, and a read and a write in one
cycle of the two-port shell with one of them in the spare row. No case broke them. That
reading took the wrapper's credit logic from the specification rather than from its RTL. The
scheduler's read of the log's drained flag without a register, the last RTL change of the
release, was worked the same way: a fail on the last read, two lanes finishing in one cycle,
a full log at the end of a run and a power-up run at link stages 0 and 3 with two benches
outside the repository, an abort and a held START by reading only. No case broke it.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A controller with five macros has a 3-bit online slot index and five-entry slot
       tables. Slot values 5 to 7 read past the end of four tables, which simulation reads
       as X and the netlist as some other value, so the equivalence check of the layout
       build ends with no verdict. Only controllers whose macro count is not a power of two
       show it, and no table of the lint and elab runs had one before.
     - medium
     - Every slot table holds an entry for each value of the index, the unused ones
       constant zero, and the online checker asserts that every slot index stays below the
       slot count.
     - ``make elab`` of the layout build, ``make equivalence`` (both RTL jobs equal), the
       online unit bench with five macros on a controller, suites ``online``,
       ``two_port_online`` and ``layout``
   * - At three link stages a March C- run at read latency 2 whose ``ctrl_done`` waits for
       the analyzer's verdict of its last reads takes 10N + 33 ``clk`` cycles (673 at
       N = 64), one over the target. Each link stage adds two cycles, and the verdict path
       keeps three cycles of slack at one stage.
     - medium
     - The verdict and the weight return reach the scheduler in the same cycle, and the
       log's drained flag came two cycles later, one of them through a register of its own
       in the scheduler. That register is removed. The flag is an AND of flops in the log
       and sits beside the verdict reduction, so no path grows. ``ctrl_done`` now rises in
       cycle t + 6 + L after a last fail with Q = 0 (t taken from the fail's stamp, as suite
       ``cycles_end`` takes it), and such a run takes 10N + 32 cycles
       (672 at N = 64) at three link stages.
     - suites ``cycles_l3``, ``cycles_end_l3`` and ``two_port_cycles_l3``
   * - Fuse records give both spare rows of a macro one row, or both spare columns one data
       bit, from a foreign image or from a PROGRAM cut after an even number of bits. The
       specification said neither which spare the macro uses nor what the analyzer counts as
       free.
     - medium
     - Spare 0 is used, and the cells of spare 1 are undefined after such a pair is split
       until they are written (Macro pins). The analyzer counts both as in use, and its
       checker asserts that a new spare never names the row or bit of another spare of its
       kind. The cut PROGRAM itself is listed in ``doc/known_issues.rst``.
     - suites ``sram_model`` and ``sram_model_2p`` (``both_spares_on_one_row_and_bit``),
       unit bench ``unit_shell`` (its seventh phase), suite ``repair``
       (``both_spares_of_a_kind_on_one_row_or_bit``)
   * - The specification counted cycles from "the START is accepted" in two senses: the
       register block's accept of the access and the START's response two cycles later. A
       verifier reading the first sense expects ``func_stall`` two cycles early.
     - low
     - The register block section states that a START takes effect in its response cycle
       and that every count from an accepted START starts there.
     - suites ``two_port_online`` (``window_request_meets_two_port_start``) and
       ``two_port_meet`` (``start_held_while_an_engine_is_enabled``)
   * - A window dropped by ``rst_n`` and ``func_rst_n`` together releases ``func_stall`` at
       the assertion of the later reset, between clock edges, so a request still held by the
       owner is performed at the next edge. The specification gave no time for it.
     - low
     - The online section's reset table states it.
     - suite ``two_port_stall`` (``both_resets_in_the_shorter_last_window``)
   * - Synthesis of the full table on the two-port RTL misses the 100 ps margin by 18.2 ps
       on the path from a wrapper's run control through the analyzer's search start into the
       enable of its candidate stage, and by 1.4 ps (another seed of the same logic) from a
       diagnosis group's merge stamp through the merge pop and the slots' push into the fail
       pool's write decode.
     - medium
     - The search's candidate registers load in every cycle, since they are read only in the
       cycle after a start. The fail pool writes the entry under its write pointer on every
       fail of the holder's link, and the push only moves the pointer.
     - ``make synth`` at seeds 0, 1 and 2 of both tops (``syn/README.rst``), the analyzer and
       diagnosis log unit benches, suites ``bira``, ``fail_credit`` and ``cover_stop``

ECC review
----------

The plan for ECC-protected macros was reviewed before its RTL was written, by working the
cases below on the plan and the specification. When the rows were written, the analyzer and
repair unit benches and the analyzer's queue proof had been run on the new analyzer and
repair segment RTL, and suites ``bira`` and ``repair`` and the tests ``raw_mode_repair``,
``through_mode_single_cells_pass`` and ``cycle_target_worst_end`` of suite ``ecc`` on the
merged RTL of the ECC work. The other tests named below had not been run. ``make test``
runs every test named, the unit benches ``unit_lane_ecc``, ``unit_collar_ecc`` and
``unit_ecc_record`` included. The last two rows were found later, by a reading of the ECC
RTL against the specification and by the first synthesis of the full table with its ECC
entries.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The decode register of an ECC entry puts one more ``clk`` cycle between
       ``mem_rdata`` and the collar's read return buffer. With a buffer of RL + 1 words
       and the read-pending and tag pipelines at RL, a run clock stop leaves one read more
       in flight than the buffer holds, and the stamps and the lane's finish come a cycle
       before the reads reach the compare.
     - high
     - The decode register counts as one more cycle of read latency in the whole test path
       (``cfg_test_latency``). The collar's read-pending pipeline and the compare's tag
       pipeline use it, the return buffer holds RL + 2 words, and the stamps are i + RL + 6
       and the finish e + RL + 7 on an ECC entry. Entries without ECC keep their timing.
     - lane bench ``unit_lane_ecc`` (stamps at i + RL + 6, the finish at e + RL + 7, RL + 2
       reads in flight at a stop), ``unit_collar_ecc``, the collar checker's buffer depth
       assertion, suite ``ecc_log_stop`` (``stop_in_read_only_element``,
       ``stop_and_resume_through_mode``), suite ``ecc`` (``cycle_target``,
       ``cycle_target_worst_end``)
   * - The owner's reads and the test's reads share the decode register. Reset by
       ``rst_n``, it drops an owner's read in flight while the owner runs on. Reset by
       ``func_rst_n``, it drops the test reads of a running test. Flags taken from the
       register itself are X from power-up until the first read.
     - high
     - The data, syndrome and class flops of the decode register have no reset and load
       in every cycle. The owner's flags come from a read-valid pipeline on
       ``func_rst_n``, and test reads are qualified by the lane's tags on ``rst_n``, so
       neither reset alone disturbs the other side's reads.
     - suite ``ecc_func`` (``reads_across_func_rst_n``, ``reads_across_rst_n``,
       ``runs_with_func_rst_n``), the collar checker's flag assertions
   * - The pass rule failed a good ECC entry whose single-bit errors the code corrects in
       through mode. ``ctrl_done`` waited for an analyzer verdict on reads that the code had
       already judged, although such fails are not cells a spare can take, and a soft
       repair after the run took spares from them. The stamp and finish formulas were one
       cycle short on ECC entries.
     - high
     - The specification lists every exception of ECC entries in one place. A corrected
       read whose data match is an info entry, logged but no fail. In modes 1 to 3 the
       analyzer takes no fail and gives the not-analysed verdict (``DONE``,
       ``NOT_ANALYSED``, no ``REPAIRABLE``, no new spare) in the cycle in which it would
       give the verdict of a run without a fail. Soft repair and fuse programming use done
       and repairable results only, so they leave such a macro's repair as it is.
     - analyzer bench ``unit_bira`` (``not_analysed_runs``, ``not_analysed_cleared``),
       repair bench ``unit_repair`` (``not_analysed_program``,
       ``not_analysed_soft_repair``, ``not_analysed_second_insertion``), the analyzer's
       and the repair segment's checker assertions, the proof ``gmb_bira_queue``
       (``make formal``), suite ``ecc`` (``through_mode_single_cells_pass``,
       ``raw_mode_repair``, ``cycle_target_worst_end``)
   * - Two macros of one controller raise flags in the same cycle. A record that takes one
       event per cycle loses one of them, its first event depends on the link's order, and
       ``OVERFLOW`` has no rule. An uncorrectable read in the cycle of a power-up fail or an
       online mismatch gives the fault report two causes with no order between them.
     - medium
     - The record counts every event of the cycle, saturating at 0xFFFF. With no first
       event it takes an uncorrectable event before a corrected one and then the lowest
       macro index, and every other event sets ``OVERFLOW``. The fault report takes the
       lowest cause number of the cycle, and for cause 3 the lowest macro.
     - suite ``ecc_func`` (``same_cycle_events``, ``counts_saturate``,
       ``clear_near_events``), suite ``ecc_func_safety``
       (``uncorrectable_reads_raise_safety_error``,
       ``uncorrectable_read_meets_powerup_fail``,
       ``uncorrectable_read_meets_online_mismatch``), the record bench ``unit_ecc_record``
   * - On a two-port ECC entry a functional read performed on the same edge as a write to
       the same address returns whatever the macro gives. Its syndrome is that of no stored
       word, so the flags, the record and ``safety_error`` report an error that is not there.
     - medium
     - The collar compares the two addresses, and such a read raises no flag and reports
       no event.
     - suite ``ecc_func_safety`` (``two_port_collision``), the collar checker's assertion
       on reads that meet a write of their address
   * - ``ECC_CLEAR`` left the register block one cycle after the cycle in which it was
       executed. A read of ``ECC_COUNT``, ``ECC_EVENT`` or ``ECC_ADDR`` executed in that
       cycle did not yet show an event that the clear then removed, so software could lose
       an event it had never read.
     - medium
     - The clear leaves the register block in its execute cycle, and the record applies it
       under the events of that cycle, so a read executed in the clear's cycle shows
       exactly the events that the clear removes.
     - suite ``ecc_record_safety`` (``read_and_clear_agree``,
       ``clear_in_the_cycle_of_an_event``, ``record_bound_at_the_registers``)
   * - At D = 135 the column match of the syndrome did not fit between the syndrome tree
       and the decode register, and the owner's write path through the shared encoder to
       ``mem_wdata`` missed the synthesis tool's layout estimate by 15 ps.
     - medium
     - The class is decoded from the registered syndrome, and the write word is formed as
       the encoder's output under an early select, XORed with one early operand (the
       window word, the raw test word or the inject word).
     - ``make synth`` of both tops at seed 0 (``README.rst``), suites ``ecc``, ``ecc_func``
       and ``ecc_func_safety``, unit benches ``unit_collar_ecc`` and ``unit_lane_ecc_rtl``,
       the collar's ECC proofs

Test access and stop status review
----------------------------------

The cases below were found by reading the test access, the scheduler and the constraints
of the layout build against the specification. Each changed the RTL or the constraints,
and the layout build was laid out again afterwards.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A REG_ACCESS GO scan shifted right behind another GO captures BUSY, and the first
       access completes during its shift. The GO was gated with the status at Update-DR
       alone, so it was performed, while the host takes a scan that captured BUSY as
       dropped and repeats it. A second ``LOG_POP`` write removed an entry nobody read, and
       a START or ``FUSE_CMD`` acted twice. The same held for the first GO after ``rst_n``
       or ``trst_n``. In the converse case a GO whose scan captured READY and that met
       ``rst_n`` at Update-DR was dropped, and the host read the previous access's READY
       and data as its own.
     - high
     - The REG_ACCESS TDR registers whether its capture read BUSY and queues a GO only when
       neither that capture nor the status at Update-DR is BUSY. A GO whose scan captured
       another status and that meets BUSY at Update-DR ends ABORTED with read data 0.
     - suite ``jtag`` (``go_scan_capturing_busy_back_to_back``,
       ``log_pop_shifted_in_flight``, ``go_scan_capturing_busy_after_resets``), suite
       ``resets`` (``rst_n_during_a_go_scan``), the access unit bench
   * - A controller's log is full and k fail entries of a lane that has finished wait in
       the controller's slots and pool. No lane FIFO fills behind them, so the run waits for
       pops with ``ACTIVE`` 1 while ``RUN_STATUS.STOPPED`` reads 0, and software that
       drains the log on STOPPED waits for ever.
     - medium
     - Each controller's log gives the scheduler a registered level for a full log with
       entries waiting, which the scheduler ORs into the stopped flag in the run and drain
       states until an abort is taken.
     - suites ``log_wait`` and ``log_wait_prod`` (k = 1 to 6, over APB and through the
       TAP, with pops and with an ABORT while entries wait), the scheduler's and the log's
       checker assertions, the proof ``gmb_scheduler_flags``
   * - ``rst_n`` alone falls at the ``tck`` edge at which the TDR takes the held response of
       a completed access. The response was a ``clk`` register that ``rst_n`` cleared
       asynchronously in several bits, so each ``tck`` flop could take the old or the new
       value: a BUSY that stays in the TDR, an ERROR, or READY with part of the data
       cleared. The ``tck`` side also read the reset synchronizer's output directly in
       several flops.
     - high
     - Only an abort flag of the held response is reset. The ``tck`` side copies the
       response and the flag bit for bit at the completing edge and decodes status, data,
       snapshot and head from the copy one cycle later. Its decisions read the system reset
       through one flop, and a queued access also waits for the synchronizer itself, so an
       access queued before ``rst_n`` with ``tck`` stopped is not issued after the reset.
     - proof ``gmb_tck_bridge`` with its deliberate proof bugs (``make formal``,
       ``make formal-bugs``), the bridge checker, suite ``access_resets``
       (``rst_n_at_register_read_completion``, ``rst_n_at_log_pop_completion``,
       ``rst_n_after_a_read_through_cocotbext_jtag``), suite ``resets``
   * - ``trst_n`` alone cuts the transfer kind of a log pop from POP to NONE at the ``clk``
       edge that takes the request. The state register chose ISSUE or SAMPLE from the kind
       while the request copy took its own sample, so the register block could receive the
       pop's request with ``log_pop`` 0 and perform the last register write again, a START
       among them.
     - high
     - The ``clk`` side registers the request in the taking edge and decides from that
       copy alone in the next cycle.
     - proof ``gmb_tck_bridge`` (the taking edge sets every other ``clk`` register the same
       whatever the request), suite ``access_resets`` (``trst_n_at_log_pop_take``,
       ``trst_n_at_start_write_take``)
   * - Both constraint files cut setup and hold to every synchronizer register. That also
       cut the four synchronizers of each online engine, whose inputs are ``clk``
       registers, while the scheduler's copies that stand for them are timed, so nothing
       bounded the cycle in which the engine sees ENABLE and the run.
     - medium
     - The false path covers only paths that the other clock launches into a
       synchronizer. The layout report lists the setup and hold slack of every path into a
       synchronizer at both corners.
     - ``make synth`` and ``make pnr`` (``syn/README.rst``)

Online window and repair review
-------------------------------

The case below was seen on the layout build with ``func_rst_n`` asserted alone at random
points of online windows on macros with fused spares. Its fix changed the RTL of the repair
segment, the collar and the wrapper.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - ``func_rst_n[c]`` alone during an online window of a macro whose spare row or spare
       column replaces cells of the window. The reset cleared the macro's repair outputs at
       once, so the write-back went through the cleared repair into the replaced cells, and
       the spare kept what the interrupted element had written. Once the repair was loaded
       again, the owner read complemented bits in those words.
     - high
     - The repair outputs of a macro are held while a window holds it, from the rise of the
       window's stall to the release, so the write-back goes through the repair that the
       window was granted with. A reset, load or soft repair in that time reaches the
       outputs at the release. The loaded flag and the stall of an unloaded repair are not
       held (specification rule).
     - suites ``online_repair_reset`` and ``online_repair_load`` on the layout testbench,
       suites ``online_repair_hold`` and ``online_repair_hold_l0`` on the safety testbench,
       the hold test of the repair unit bench ``dv/unit/repair``, the proof
       ``gmb_repair_hold`` with deliberate proof bugs 32 to 35, and ``make synth``, ``make
       pnr``, ``make equivalence`` and ``make gatesim`` of the layout build laid out again
