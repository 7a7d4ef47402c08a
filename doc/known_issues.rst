Known issues
============

This list belongs to release 1.0 and the two-port macros built after it, which are not yet
a release. Each entry is a limit or a weakness that remains, with its reason. None of them
is data corruption or a hang. Every feature of the requirements is built and wired into
both shipped tops. One target is missed at three link stages (March C- at three link
stages, below), and the one test that measures it is listed as a known issue of its suite;
every other test passes and every other target is met (``README.rst``, Measured results).
ECC syndrome logging, shared-bus collars, register-file test and compressed fuse storage
are later work and are not built.

Tests
-----

No test of ``make test`` or ``make test-release`` fails except
``march_cm_2p_cycle_target_worst_end`` of suite ``two_port_cycles_l3``, which is named as a
known issue of that suite (``dv/tests/suites.yaml``) for the miss below. Every mutant row of
``dv/mutants/mutants.tsv`` is killed by its named test or proved equivalent (rows 10, 15,
22, 24, 36, 40 and 42 by eqy, row 28 by the miter described below), and none is waived.
Row 42 is proved on the ``twoport`` and ``powerup32tp`` tables only, because its proof on
the full table had done about 1,600 of 9,632 partitions after ten minutes and was stopped.

Limits and weaknesses
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and state
   * - Two-port macros in synthesis and layout
     - Both tops with the full table, sixteen two-port entries among them, were synthesized at
       seed 0 only (commit ``62d7b94``, ``syn/README.rst``). Every group keeps the 100 ps margin,
       the lowest by 41.1 ps (production) and 36.1 ps (safety), but the synthesis tool's layout
       estimate meets the clock with nothing to spare on both tops, on a fail slot select and on
       the online weight return into the scheduler's free budget. Seeds 1 and 2 have not been
       run, and the online engine changed after these runs (its slot tables), so release 1.1's
       synthesis figures are still to be made on one tree. The reduced layout build places and
       routes one two-port entry (124 x 62 on the platform's 128 x 64 register file).
   * - Concurrent reads in proofs
     - The next position that the address generator announces is proved without a bound at
       three small two-port geometries (``gmb_cread_next``), but the concurrent reads of the
       whole issue stage with a free program are proved to depth 12 only
       (``gmb_cread_order``), because the unbounded engines did not finish within five
       minutes at any geometry. The address-order proof of the element walk runs
       single-port geometries only.
   * - Two-port tests
     - The suites ``two_port`` and ``two_port_deep`` check concurrent reads through the log,
       the stamps and the verdicts. Suites ``two_port_system`` and ``two_port_stall`` check both
       ports' pins cycle by cycle, the latter through a two-port March C- run, an online window,
       the repair reload after ``func_rst_n`` and the power-up hold, with a read, a write and a
       write beside a read held through each stall. The reload there is run with a blank fuse
       image only, so a held read of a row that the reload repairs again is not run. Every
       two-port suite runs at link stages 0 and 3 (the suites and their ``_l0`` or ``_l3``
       configurations), and ``two_port``, ``two_port_deep``, ``two_port_powerup`` and
       ``two_port_cycles`` also at 1. ``sram_model_2p`` tests the SRAM model alone, which has no
       link. Suite ``two_port_stall`` resets the shorter last window (8 of 200 words at read
       latency 1, 32 of 96 words at read latency 2 on a macro with spares, W = 64) with ``rst_n``
       alone and ``func_rst_n`` alone in the prediction pass and in every element. ``rst_n`` and
       ``func_rst_n`` together are not applied in a shorter last window. Masked functional writes
       at the crossings of spare rows and columns are tested after a fuse load in the production
       build (``two_port_system``), not after a soft repair, in the safety build or around an
       online window. Concurrent reads next to a pass boundary are reached only by the loaded
       programs of suite ``two_port``, because the two-port March C- issues none there.
   * - March C- at three link stages
     - At ``LINK_STAGES`` 3 a March C- run whose ``ctrl_done`` waits for the analyzer's verdict
       of its last reads (two spare rows and two spare columns, last reads failing) takes 673
       ``clk`` cycles at N = 64 and 10,273 at N = 1,024 against 672 and 10,272 (10N + 32), in five
       of the six cases of ``march_cm_2p_cycle_target_worst_end`` in suite ``two_port_cycles_l3``.
       Every link stage adds two cycles to the run (the start down the link and the done back up),
       and the verdict path keeps three cycles of slack at one stage. The plain runs meet the
       target at three stages (671 and 10,271), and every run meets it at 0 to 2 stages. The
       single-port suites ``cycles`` and ``cycles_end`` run at one stage only; by the same count
       their worst ends would take 673 cycles at three. No change to the end of run has been
       tried: the verdict stage that costs the cycle was added to meet 425 MHz in the analyzer.
   * - Spares on one row or bit
     - The specification does not say which spare a macro uses when both spare rows name one
       physical row or both spare columns one data bit. The analyzer never allocates two spares
       so, but a fuse image or a soft repair can. The SRAM model and the reference model then use
       spare 0.
   * - Fail credit pool
     - Every lane keeps two own credits and each controller lends a pool of R - 2 credits
       (R = 2L + 6) to one lane at a time, a lane that wants it first. One macro failing on
       every read loses no ``clk`` cycle at L = 0 to 3 (suites ``fail_margin_l0`` to
       ``fail_margin_l3``). Where the pool sits on an idle lane when another lane starts to
       fail, the hand-over costs 3, 6, 13 and 18 ``clk`` cycles at L = 0 to 3 (bound 6L + 13,
       worked out from the register chain, not proved). A holder that keeps failing keeps
       the pool, so a second failing lane of the controller runs on its own two credits, and
       four macros of one controller failing on every read lose 11, 20, 37 and 47 ``clk``
       cycles over a run of about 60 run cycles, which the specification allows because the
       log takes one entry per cycle. The log and ``RUN_CYCLES`` are those of the model in
       every case. Mutant 34 of ``dv/mutants/mutants.tsv`` starts every lane with no credit of
       its own, and suite ``fail_credit`` kills it: the first case of
       ``one_lane_failing_on_every_read`` finds controller 0 not done after 50,048 cycles
       (``python3 scripts/mutants.py run 34``). The pool's worst path runs from the group keys
       through the final merge compare and the holder's slot push into the write select of the
       pool's entries. On the ``ctrl1`` table it meets 425 MHz with the 100 ps margin by
       409 ps, 256 ps and 412 ps at safety seeds 0, 1 and 2 (``make synth SYNTH_TABLE=ctrl1
       SYNTH_TOPS=gmb_top_safety``, commit ``501d429``), so it was left as it is. With the full
       table it met by 28 ps to 243 ps in the six runs of release 1.0. On the two-port RTL it
       missed by 1.4 ps (safety, seed 0, commit ``a379611``), and the pool now writes its
       entry on every fail of the holder's link, so that the push only moves the pointer; it
       then met by 250.3 ps (production) and 221.2 ps (safety) at seed 0 (``syn/README.rst``).
   * - CI time on two cores
     - One whole ``.ci/run`` held to two cores (``taskset -c 0,1``) passed on commit
       ``9e889f7``, whose ``rtl/`` and ``dv/`` are those of this tree, in 4,989 s (83
       minutes), against about 90 minutes aimed at and the two-hour limit. The other six
       cores ran other work meanwhile (a second ``.ci/run``, the layout, equivalence and
       gate-level runs and ``make test-release``), so memory bandwidth and disk were shared.
       The Verilator part of ``make test`` took 6,300 s of CPU time. Ten suite
       configurations at zero and three link stages and the two-port safety builds of the lane
       bench were added in this version, and ccache and one shared copy of the simulator's
       run-time library were added to cut compile time. The margin to the aim is small, and
       the Verilator builds, one per suite configuration, are most of it.
   * - Suites kept out of CI
     - ``make test-release`` runs ``full_release`` (the whole-table run over four rows with
       two faults on one macro of every controller) and ``fail_margin_l0`` to
       ``fail_margin_l3``, which are kept out of ``make test`` for CI time and are run
       before each release. CI keeps ``full``, one run of all 128 macros over one row.
   * - Fewer controllers in lint and elab
     - ``make lint`` and ``make elab`` take the full table (eight controllers) and the layout
       table (one). Tables of two to seven controllers are compiled only by the simulations
       of the suites that use them.
   * - LOG TDR of an absent controller
     - A TDR has no error path, so a LOG scan can name a controller that the table does not
       build. It reads as an empty log (``VALID`` 0) and nothing is popped, as the
       specification states.
   * - Register request cut by ``rst_n``
     - The top-level cases that cut a register request while it is itself high
       (``test_resets.rst_n_across_a_register_request``,
       ``test_apb.tap_request_across_rst_n``) find that moment through the testbench
       hierarchy (``tb_reg_in_flight`` in ``dv/tb/gmb_tb_core.svh``, which ``gmb_tb_prod`` and
       ``gmb_tb_safety`` include), because no port shows it. A rename of the bridge's ``bridge_tdr_reg_busy`` or
       ``tck_reg_pending_q``, or of the hierarchy to it, breaks the build of those benches.
   * - TAP master of the top-level suites
     - Suite ``jtag`` drives the TAP through cocotbext-jtag. The other suites keep the
       bit-banging master, because cocotbext-jtag's ``tck`` runs only during its own scans
       at one period, and those suites need the bridge's refresh between scans, pause
       states drawn from the suite's seed, ``trst_n`` between two edges of a scan and
       ``tck`` stopped with a request pending.
   * - Full table under Verilator
     - The ``full`` suites run on the four-state simulator only. Verilator specializes every
       wrapper, lane, collar and SRAM model for its macro's parameters, so the 128 macros give
       257 MB of C++ against 13 MB for the small table, and its build took longer than the
       runner's 30 minute limit.
   * - Tests that need X
     - ``test_sram_model.read_latency_and_x``, ``test_sram_model.random_faults_repaired``
       and ``test_repair.access_after_func_rst`` are skipped, with the reason, on Verilator
       and run on the four-state simulator in ``make test``.
   * - Layout build writes whole words
     - The platform macros have no write mask, so the layout top has no ``func_mask`` port
       and every functional write stores the whole word. The two-port entry's shell sets every
       mask bit of the register file. With a spare column enabled, the layout macro models differ
       from the SRAM model in three fault effects: an address decoder fault moves the spare bits
       with the word, and a coupling fault or a port disturb driven from a replaced bit still
       acts. The shell bench and the layout suite leave these cases out. The layout bench matches
       each macro model to its table entry by ports and size, so a table with two entries of the
       same ports on the same platform macro stops elaboration. The shell bench clears its faults
       and writes every word before each phase's faults. The two-port entry has one column
       select, so a column-fast order carries no concurrent read on it, and the layout tests run
       the two-port March C- row-fast only.
   * - Layout sign-off
     - The grid step of ``make pnr`` reports nothing and every supply shape is joined after
       routing. No DRC beyond the router's own check and no LVS have been run, and the IR
       drop is that of the flow's default activity. The timer drops the unconditional
       A-to-Y arc that only the fast-corner Liberty gives XOR2 and XNOR2. It is never faster
       than the faster conditional arc but up to 6.2 ps (x2 cells) and 32.3 ps (XOR2x1)
       faster than the slower one, and the worst hold slack through these cells is 50.4 ps
       against 18.9 ps for the design (``make pnr``, commit ``9e889f7``). The macro step leaves a macro in place where its
       neighbours are too close, and a strap across its edge then stops the flow at the
       grid check.
   * - Equivalence of the layout netlist
     - ``make equivalence`` proves the RTL against the synthesized netlist twice, with
       registers free and with registers paired by name against the RTL rewritten from the
       register record of synthesis, and the synthesized against the routed netlist with
       registers paired. Only the paired jobs can show a difference: they find every
       deliberate bug of ``dv/gate/rtl_bugs.tsv`` and ``dv/gate/netlist_bugs.tsv`` with a
       counterexample (``make equivalence-bugs``), while the job with registers free gave no
       verdict on the one bug copy it was run on (``synth_inverted_gate``, at its 900 s
       budget), so only its pass on the real netlist counts. The paired RTL job takes on the
       word of synthesis the register bits that it removed as constant (6,327) or unused
       (572) and the 39 that it merged into an equal bit, which the free job covers.
       Glitches on clocks and resets and the crossings between ``clk`` and ``tck`` are not
       checked, and the free job says nothing about power-up values. A bug job passes on any
       difference with a counterexample, wherever it lies, so a row counts only where the
       real netlist's paired job is equal. Row ``concurrent_read_address_inverted`` is
       planted on the lane's read address, which reaches its first register in the collar,
       so its difference shows at the same register as that of
       ``collar_read_address_swapped``. On the five-entry build before the online slot
       tables were sized to every index value, the real design's paired job ended without a
       verdict and row ``compare_fail_inverted`` passed on that same difference, not on its
       own.
   * - Gate-level test length
     - ``make gatesim`` runs suite ``gate`` on the synthesized netlist to its end, but the
       four-state simulator runs the netlist at about 3 to 12 ``clk`` cycles a second with
       the cocotb library loaded (about 100 without it), so the test is limited to March C-
       over rows 0 to 15 of the four single-port macros and the two-port March C- over rows 0 to
       15 of the two-port entry (5,046 ``clk`` cycles). The routed netlist was not simulated.
       Where a bug leaves log words unknown, the drain stops on a Python type error at the
       unknown ``PRDATA`` word rather than on a scoreboard mismatch, so the message does not
       name the entry.
   * - Formal proofs
     - The address-order harness drives the address generator from a model of the
       sequencer's element control, not the RTL sequencer, because a proof over the whole
       issue stage with a free program did not finish in 15 minutes. The k-induction proofs
       of address order and both FIFOs read the units' own registers, so a rename of those
       registers stops ``make formal`` until the harness follows it. The collar is proved at
       one geometry (12 words x 8 bits, mux 2, read latency 2). Four of the deliberate
       bugs of ``dv/formal/bugs.tsv`` fail first on a helper assertion. ``make model`` runs
       the Murphi model of the fail path with one own credit per lane and a pool of two, not
       the design's counts. At the counts of L = 0 (two and four) it was run by editing the
       constants only with lane 0 running six cycles and lane 1 one, which holds the case of
       the design review (6,496,158 states in 246 s on two threads, no error), because runs in
       which both lanes can want the pool did not finish in five minutes. Why the smaller
       counts carry over is argued in ``dv/protocol/README.rst``, not proved. The analyzer's
       checker asserts that its search never starts over a staged fail, but not over a fail
       accepted in the same cycle, and the queue proof sends no fail in or after the lane's
       finish, so the term of ``search_start`` that waits for such a fail is neither
       asserted nor proved. The scramble map and the order step of the proofs and the bound
       checkers are one definition (``rtl/gmb_chk_pkg.sv``), so an error in it would pass
       both; the reference model and the lane bench keep their own. ``gmb_apb_miter_fv``
       keeps its own reset assumptions, because the proof of mutant 28 names its files. The
       lane and issue unit benches do not compile ``gmb_addr_gen_chk``, so its assertions run
       in the suites only. The online engine's slot index bounds are asserted in simulation
       and not proved.
   * - Proof of mutant 28
     - Row 28 of ``dv/mutants/mutants.tsv`` is proved by a miter of ``gmb_apb`` and its
       mutated copy that assumes the register block answers exactly two cycles after an
       accept, and that rule is proved of ``gmb_regs`` with both requesters free and of
       ``gmb_apb``'s ports inside ``gmb_access``. That the mutated ``gmb_apb`` still keeps
       the rule inside ``gmb_access`` is argued by induction in ``dv/mutants/README.rst``, not
       proved by a tool. The proof files list the register block's files by hand, so a new
       file of that block stops those tasks until it is added.
   * - Scheduler flags
     - The scheduler's registered pending, charged and due flags and ``finish_in_time`` are
       proved by k-induction at 3 macros (``LINK_STAGES`` 0, 1 and 3) and 16 macros
       (``LINK_STAGES`` 3), assuming that each finish carries the run cycle count of 1 to
       2L + 1 ``clk`` cycles earlier, from after its lane's start. That assumption is read
       from the wrapper RTL and is neither proved nor asserted, and the 128-macro table is not
       proved.
   * - Register areas
     - The three register areas share one execute stage module (``gmb_regs_stage``), whose
       write data width each area sets. The response register and the read word's OR are still
       written out in each area file.
   * - Full-size layout
     - Only the reduced build (one controller, five macros) is placed and routed. The full
       table is synthesized and timed before layout (``make synth``), with wire loads by
       fan-out and 100 ps of the period kept for wires, and the synthesis tool's layout
       estimate.
   * - Coverage points not analysed
     - ``gmb_apb.sv`` is the one file under 90 % of its branches (77.8 %), from the listed
       ``APB_HELD`` points. The lane unit bench does not clear a run during an online window,
       so the collar's wait for the window's release is reached by the suites only, and it
       runs on Verilator only: on the four-state simulator its collar checker reports a
       window in test mode and nine of its tests report fail entries never sent. The arm of an infinite lower key
       in the merge compares of ``gmb_diag_group`` and ``gmb_diag_log`` had no count because
       the simulator places the count of an ``if`` arm after its statements, and a ``return``
       there becomes a jump past it. With one exit the arm counts 1,512,516 in
       ``gmb_diag_group`` and 75,683 in ``gmb_diag_log`` in the run at depth 4, link 0 and
       seed 1 of the ``diag_log`` unit bench with coverage, and its two rows left the list of
       unreached points. The arms of ``gmb_bira_loop`` that declare a must-repair
       unrepairable are reached by the analyzer unit bench and suite ``bira``, and the two
       that cannot be reached were removed (``dv/README.rst``). The ``make coverage`` of this
       release left no point neither hit nor listed.
   * - Suite run times
     - On the full table one ``clk`` cycle costs about 5 to 8 ms of simulation with the
       design idle, so ``full`` takes most of its time in the TAP traffic of its setup and
       log drain.
