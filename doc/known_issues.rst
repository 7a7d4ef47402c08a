Known issues
============

This list belongs to release 1.1. Each entry is a limit or a weakness that remains, with its
reason. None of them is a hang. A fuse program cut by a reset or a loss of power (see
Weaknesses) can leave a record that loads a wrong repair, which VERIFY reports. Every
feature of the requirements is built and wired into both shipped tops. The tree also holds
ECC-protected macros with syndrome logging, which are not yet part of a release, and their
open items are listed under ECC-protected macros. Shared-bus collars, register-file test
and compressed fuse storage are later work and are not built.

Missed targets
--------------

No target is missed in the release runs on commit ``427910a`` (``README.rst``, Measured
results). March C- at read latency 2 is checked against 10N + 32
at link stages 0, 1 and 3, also in the worst ends of run (suites ``cycles``,
``cycles_end``, ``two_port_cycles`` and their ``_l0`` and ``_l3`` configurations).
On the ECC entries, which are not yet released, the worst end of run at three link
stages is one cycle over 10N + 32 (see ECC-protected macros).

With the ECC entries the layout build closes on the RTL of commit ``15ae01a``, laid out by
a new run, with no DRC violation after routing, timing met at both corners and every net
routed (``make pnr``, ``syn/README.rst``, Layout). Before it, the two-port register file's
abstract, whose ``VDD`` and ``VSS`` bars lie 0.024 um from many of its signal pins, left
231 violations (70 shorts) unmirrored and 348 mirrored (commit ``9114e3e``). The router's
via on each pin overhung the pin by 0.001 um toward the bars until the macro's pin edge was
put on an M5 track. The gap of 0.024 um between those pins and the bars lies inside the
abstract and is not checked by the router.

With the full table and its ECC entries every ``clk`` group keeps the 100 ps margin and the
synthesis tool's estimate of the layout meets the clock in every run on the RTL of commit
``15ae01a`` (``make synth``, both tops at seeds 0, 1 and 2). The room left is small. The
lowest group is the safety top's scheduler at 2.6 ps at seed 1, on the path from an online
engine's state to the scheduler's ``free_q``, and the lowest estimate is 0.5 ps in the same
run, on the owner's write through the encoder.

The estimate of the production top meets the clock by 2.2 ps on the owner's write path
through the encoder, where it missed by 4.6 ps on commit ``12947ec``. On commit ``4a67bcc``
the safety top missed it by 24.0 ps on the same path and the production top met it. The
RTL of that path did not change between these commits, so the estimate moves with the
order in which synthesis takes the gates.

Checks not run or waived
------------------------

No row of ``dv/mutants/mutants.tsv`` is waived. Rows 10, 15, 22, 24, 36, 40 and 42 are
proved equivalent by eqy and row 28 by the miter described below, and ``make mutants`` runs
every other row against its named test (``README.rst``, Measured results). The coverage
points and cover bins that ``make coverage`` leaves out are listed with their reasons in
``dv/README.rst``. The checks below are not run, or are run on a part of the design only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason and state
   * - Full-size layout
     - Only the reduced build (one controller, five macros) is placed and routed. The full
       table is synthesized and timed before layout (``make synth``), with wire loads by
       fan-out, 100 ps of the period kept for wires and the synthesis tool's estimate of the
       layout.
   * - Layout sign-off
     - No DRC beyond the router's check and no LVS have been run, and the IR drop is that
       of the flow's default activity. The timer drops the unconditional A-to-Y arc that only
       the fast-corner Liberty gives XOR2 and XNOR2. It is never faster than the faster
       conditional arc but up to 6.2 ps (x2 cells) and 32.3 ps (XOR2x1) faster than the slower
       one. The worst hold slack through these cells is 42.2 ps against 19.0 ps for the
       design (``make pnr``, commit ``15ae01a``).
   * - Gate-level simulation
     - ``make gatesim`` runs suite ``gate`` on the synthesized netlist of the layout build.
       The routed netlist was run on commit ``15ae01a`` (``make gatesim
       GATESIM_NETLIST=<routed netlist>``), without timing. The four-state simulator runs
       the netlist at about 3 to 18 ``clk`` cycles a second with the cocotb library loaded
       (about 100 without it), so the test is limited to March C- over rows 0 to 15 of the four
       single-port macros, the two-port March C- over the same rows of the two-port entry
       and a through-mode run of the ECC entry (5,981 ``clk`` cycles on commit ``15ae01a``).
   * - Equivalence of the layout netlist
     - ``make equivalence`` proves the RTL against the synthesized netlist twice, with
       registers free and with registers paired by name against the RTL rewritten from the
       register record of synthesis, and the synthesized against the routed netlist with
       registers paired. Only the paired jobs can show a difference. They find every
       deliberate bug of ``dv/gate/rtl_bugs.tsv`` and ``dv/gate/netlist_bugs.tsv`` with a
       counterexample (``make equivalence-bugs``), while the job with registers free gave
       no verdict on the bug copies it was run on (``synth_inverted_gate`` at its 900 s
       budget, and a copy with an inverted ``PSLVERR`` on an earlier netlist in 12
       minutes), so only its pass on the real netlist counts. The paired RTL job takes on
       the word of synthesis the register bits that it removed as constant or unused and
       those that it merged into an equal bit, which the free job covers. Glitches on
       clocks and resets and the crossings between ``clk`` and ``tck`` are not checked, and
       the free job says nothing about power-up values.
   * - Concurrent reads in proofs
     - The next position that the address generator announces is proved without a bound at
       three small two-port geometries (``gmb_cread_next``), but the concurrent reads of
       the whole issue stage with a free program are proved to depth 12 only
       (``gmb_cread_order``), because abc pdr did not finish within 300 s at 6 x 2 nor
       within three minutes at 4 x 1 and 3 x 4. It was not tried with k-induction, which
       would need helper assertions on the issue stage's internal registers. The
       address-order proof of the element walk runs single-port geometries only.
   * - Other proofs
     - The address-order harness drives the address generator from a model of the
       sequencer's element control, not the RTL sequencer, because a proof over the whole
       issue stage with a free program did not finish in 15 minutes. The collar is proved at
       one geometry (12 words x 8 bits, mux 2, read latency 2). The scheduler's registered
       flags and ``finish_in_time`` are proved by k-induction at 3 macros (``LINK_STAGES``
       0, 1 and 3) and 16 macros (``LINK_STAGES`` 3), assuming that each finish carries the
       run cycle count of 1 to 2L + 1 ``clk`` cycles earlier, from after its lane's start.
       That assumption is read from the wrapper RTL and is neither proved nor asserted, and
       the 128-macro table is not proved. The analyzer's checker asserts that its search never
       starts over a staged fail, but not over a fail accepted in the same cycle, and the
       queue proof sends no fail in or after the lane's finish, so the term of
       ``search_start`` that waits for such a fail is neither asserted nor proved. The online
       engine's slot index bounds are asserted in simulation and not proved.
   * - Protocol models
     - ``make model`` runs the Murphi model of the fail path with one own credit per lane and
       a pool of two, not the design's counts. At the counts of L = 0 (two and four) it was
       run by editing the constants only, with lane 0 running six cycles and lane 1 one,
       which holds the case of the design review (6,496,158 states in 246 s on two threads,
       no error), because runs in which both lanes can want the pool did not finish in five
       minutes. Why the smaller counts carry over is argued in ``dv/protocol/README.rst``,
       not proved.
   * - Proofs of mutants
     - ``make mutants`` runs the mutants that are not proved against their named tests and
       checks that each proved row's note records its command and result, but does not
       rerun the eqy proofs or the miter (``python3 scripts/mutants.py prove``). Row 42 is
       proved on the ``twoport`` and ``powerup32tp`` tables only, because its proof on the
       full table had done about 1,600 of 9,632 partitions after ten minutes and was
       stopped. Row 28 is proved by a miter of ``gmb_apb`` and its mutated copy that
       assumes the register block answers exactly two cycles after an accept. That rule is
       proved of ``gmb_regs`` with both requesters free and of ``gmb_apb``'s ports inside
       ``gmb_access``, and that the mutated ``gmb_apb`` still keeps it inside
       ``gmb_access`` is argued by induction in ``dv/mutants/README.rst``, not proved by a
       tool.
   * - Two-port tests
     - Suite ``two_port_stall`` resets the shorter last window (8 of 200 words at read
       latency 1, 32 of 96 words at read latency 2 on a macro with spares, W = 64) with
       ``rst_n`` alone, ``func_rst_n`` alone and both together in the prediction pass and in
       every element. With both together it checks that every window word holds its old
       value or its complement, because the specification lets such a window be dropped, and
       the next window starts at position 0 whether or not the engine was reset, so the test
       cannot tell the two apart. Masked functional writes at the
       crossings of spare rows and columns are tested after a fuse load in the production
       build (``two_port_system``) and after a run and soft repair in both builds
       (``two_port_system`` and ``two_port_system_safety``), not after a fuse load in the
       safety build, around an online window or after a soft repair on top of fused spares.
       These tests draw solid, checkerboard and stripe backgrounds only, because a walking
       background repeats the run for every data bit of the 144-bit macro. Suites
       ``two_port_system_safety`` and ``two_port_system_safety_l0`` run the module of
       ``two_port_system`` on the safety testbench, where its production tests are skipped
       with their reason, as its safety test is in the production suites. Suite
       ``two_port_meet`` cannot place an APB write and a START through the TAP provably in
       one cycle, because no port shows when the TAP request reaches the
       register block, and suites ``two_port_online`` and ``two_port_online_l0`` time a START
       through the TAP by polling ``RUN_STATUS`` over APB, so they check its hold within looser
       bounds than that of a START over APB. A write and a read of one address in one cycle
       are checked on the macro pins only, since the word returned is the macro's own. The
       closest placements of ``two_port_meet`` are the APB write accepted one cycle
       (``RUN_CFG``, ``BUDGET``) or three cycles (``PROG_DATA``) before the START, and three
       cycles after it. Concurrent reads next to a pass boundary are reached only by the
       loaded programs of suite ``two_port``, because the two-port March C- issues none
       there. ``sram_model_2p`` tests the SRAM model alone, which has no link.
   * - Link stages
     - The two-port suites run at link stages 0 and 3 (the suites and their ``_l0`` or
       ``_l3`` configurations), and ``two_port``, ``two_port_deep``, ``two_port_powerup``
       and ``two_port_cycles`` also at 1, and ``two_port_meet`` runs at 3 only. Of the
       single-port suites, ``log_stop`` and ``cover_stop`` run at 0, ``run_control`` at 2,
       ``sched``, ``fail_credit``, ``online`` and ``cover_online`` at 3, ``cycles`` and
       ``cycles_end`` at 0, 1 and 3 (their ``_l0`` and ``_l3`` configurations),
       ``fail_margin_l0`` to ``fail_margin_l3`` at 0 to 3, and every other suite at 1.
   * - Fewer controllers in lint and elab
     - ``make lint`` and ``make elab`` take the full table (eight controllers) and the layout
       table (one). Tables of two to seven controllers are compiled only by the simulations
       of the suites that use them.
   * - Full table under Verilator
     - The ``full`` suites run on the four-state simulator only. Verilator specializes every
       wrapper, lane, collar and SRAM model for its macro's parameters, so the 128 macros
       give 257 MB of C++ against 13 MB for the small table, and its build took longer than
       the runner's 30 minute limit.
   * - Tests that need X
     - ``test_sram_model.read_latency_and_x``, ``test_sram_model.random_faults_repaired``
       and ``test_repair.access_after_func_rst`` are skipped, with the reason, on Verilator
       and run on the four-state simulator in ``make test`` (suites ``sram_model``,
       ``sram_model_2p`` and ``repair``).
   * - Suites kept out of CI
     - ``make test-release`` runs ``full_release`` (the whole-table run over four rows with
       two faults on one macro of every controller) and ``fail_margin_l0`` to
       ``fail_margin_l3``, which are kept out of ``make test`` for CI time and are run before
       each release. CI keeps ``full``, one run of all 128 macros over one row.
   * - Coverage points not analysed
     - ``gmb_apb.sv`` is the one file under 90 % of its branches
       (77.8 %), from the listed ``APB_HELD`` points.
       The lane unit bench does not clear a run during an online window, so the collar's
       wait for the window's release is reached by the suites only. That bench runs in
       ``make test`` on Verilator only, although it also passes on the four-state simulator
       (54 of 54 runs of its nine builds, two faults and three seeds, in a run that no make
       target gives).

ECC-protected macros
--------------------

The ECC entries of the full table, their collars, lanes, analyzer verdict and functional
error record are built and wired into both shipped tops, and run by the suites ``ecc``,
``ecc_cycles``, ``ecc_l0``, ``ecc_l3``, ``ecc_log_stop``, ``ecc_powerup``, ``ecc_func``,
``ecc_func_safety``, ``ecc_record``, ``ecc_record_safety``, ``cover_ecc``,
``cover_ecc_stop`` and ``cover_ecc_func``, the layout and gate suites, and the unit
benches ``unit_ecc``, ``unit_collar_ecc``, ``unit_ecc_record``, ``unit_lane_ecc`` and
``unit_lane_ecc_rtl``. They are not yet part of a release. The items below remain open.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and state
   * - End of run at three link stages
     - An ECC entry's lane finishes at e + RL + 7, one run cycle after a plain entry's, and
       every end-of-run event of the lane follows one cycle later. At three link stages
       March C- at read latency 2 takes 672, 10,272 and 163,872 ``clk`` cycles with no fail
       (N = 64, 1,024 and 16,384), exactly at 10N + 32, and 673, 10,273 and 163,873 where the
       last read logs, one above the target (suite ``ecc_l3``, whose two worst-end tests are
       marked as known issues). At zero and one link stages the worst ends are 667 and 669
       at N = 64 (suites ``ecc_l0``, ``ecc_cycles``). Taking the compare's first register out
       of an ECC lane, whose decode register already holds the read data, would bring every
       such event one cycle earlier. That change reshapes the lane pipeline and its fail FIFO
       margin and has not been made.
   * - Implementation
     - Both tops with the full table were synthesized after the class of a read was moved
       behind the decode register, the owner's write word was rebuilt around one late
       operand and a merge group's pop select was shortened. On the RTL of commit
       ``15ae01a`` every ``clk`` group of both tops kept its margin and the synthesis
       tool's layout estimate met the clock, at 2.2 ps (production) and 2.9 ps (safety) at
       seed 0 on the owner's write path from ``func_wdata`` through the shared encoder to
       ``mem_wdata``, which the specification keeps combinational. The safety top also kept
       every margin at seeds 1 and 2, with the estimate met by 0.5 ps and 7.2 ps. The
       production top kept every margin at seeds 1 and 2 as well, with the estimate met by
       5.9 ps and 5.2 ps. On the same commit the layout build with its ECC entry met timing
       at both corners with a hold slack of 19.0 ps at the fast corner and no DRC
       violation, and its netlists passed ``make equivalence``, ``make equivalence-bugs``
       and ``make gatesim``.
   * - Whole runs
     - ``.ci/run`` from a clean clone with an empty ``HOME`` and an empty compiler cache on
       eight cores passed on commit ``75075a8`` in 2,339 s of wall time and 17,263 s of
       processor time: 1,213 tests passed and none failed (two known-issue tests of
       ``ecc_l3``), ``make mutants`` killed 48 of 48, ``make formal`` passed 78 of 78
       tasks and ``make coverage`` passed. ``build/`` held 3.7 GB at its end. That is over
       the half hour aimed at, and the processor time alone shows that a two-core machine
       would take about two hours and twenty minutes, over the two-hour limit. The run time
       has not been cut.
   * - Compile time of the largest model
     - The coverage model of the 32-macro power-up table with ECC entries (suite
       ``ecc_powerup``) was ready 1,235 s after its build started in that run, and took
       1,709 s of processor time on one thread on commit ``1cdfbf8`` on a slower machine,
       about 130 s inside the test runner's compile limit of 1,800 s. On a slower machine
       the build can reach the limit, which fails the suite.
   * - Code proofs
     - The encoder and decoder are proved at D = 8, 32 and 64. The proof at D = 135 did not
       finish within 300 s. The codec has no clock, so its own checkers are deferred
       immediate assertions, and the same rules run as concurrent assertions of the collar
       checker on the collar's words. The collar's code words are proved at 8 data bits
       only (``gmb_collar_code``), because the two-collar harness with the code properties did
       not finish within 300 s. The error record is proved at two ECC lanes, and its
       saturation only from any start state, since 32,768 events are needed from reset.
   * - Lane unit bench
     - The ECC builds of the lane bench do not check the functional flags, and no build of
       it has the safety build's ECC configuration. Mutant row 54 (the injected position of
       a test write) is seen only by the lane bench's check of the words at the macro pins,
       because the next pass rewrites the word before any read.
   * - Error record
     - In the production build the cycle in which a TAP access executes is tied to no pin,
       so suite ``ecc_record`` checks a clear against a stream of events only, and the bound
       from a flag to the registers is measured in the safety build (suite
       ``ecc_record_safety``).
   * - Log entry
     - A log entry does not hold the run's ``ECC`` mode, so software reading the log must keep
       the mode of the run.
   * - Gate-level simulation
     - The gate test runs the ECC entry in raw and through mode over rows 0 to 15, not in the
       injection modes, and the reset bench makes no functional read, so it shows the flags
       known after reset only while no read is in flight.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and state
   * - Interrupted fuse program
     - The bits of a fuse record are programmed lowest first and its parity bit last, so a
       PROGRAM cut by ``rst_n`` or a loss of power can leave a record whose parity passes
       and which loads with part of its address (about half of such cuts). It can put a spare
       on a wrong row or bit, or both spares of a kind on one row or data bit, which the
       macro then resolves as the specification states (spare 0 is used). VERIFY counts such
       a record as a mismatch and a later PROGRAM as a conflict. This was found by reading
       the fuse controller and is not tested.
   * - Spares of one kind on one row or bit
     - No status bit shows that a load has put both spares of a kind on one row or data bit,
       which wastes one spare. Only ``REPAIR_ROWS`` and ``REPAIR_COLS`` show it. The rule
       of the specification binds the macro, and it is checked on the testbench's SRAM models
       and the layout build's repair shells only.
   * - Fail credit pool
     - Every lane keeps two own credits and each controller lends a pool of R - 2 credits (R
       = 2L + 6) to one lane at a time, a lane that wants it first. One macro failing on
       every read loses no ``clk`` cycle at L = 0 to 3 (suites ``fail_margin_l0`` to
       ``fail_margin_l3``). Where the pool sits on an idle lane when another lane starts to
       fail, the hand-over costs 3, 6, 13 and 18 ``clk`` cycles at L = 0 to 3, within the
       bound of 6L + 13, which is worked out from the register chain and not proved. A
       holder that keeps failing keeps the pool, so a second failing lane of the controller
       runs on its own two credits. Four macros of one controller failing on every read lose
       11, 20, 37 and 47 ``clk`` cycles over a run of about 60 run cycles, which the
       specification allows because the log takes one entry per cycle. The log and
       ``RUN_CYCLES`` are those of the model in every case (``make test-release`` on
       commit ``427910a``).
   * - CI time on two cores
     - One whole ``.ci/run`` held to two cores (``taskset -c 0,1``) took 5,433 s (90.6
       minutes) on commit ``427910a`` of release 1.1. The ECC work adds suites, unit benches,
       proofs and mutant rows, and from parts measured on two cores while other work loaded
       the machine (``make -k -j 2 lint elab`` 252 s, ``make mutants`` 1,135 s,
       ``make formal`` 357 s, and 27 of the 75 Verilator runs of ``make test``) a whole run
       of the tree is estimated at 125 to 130 minutes, over the 90 minutes aimed at and over
       the two-hour limit. It has not been measured whole. The 43 Verilator builds, one per
       suite configuration with coverage, take most of it (the 32-macro safety builds of the
       power-up suites 450 s to 720 s each), and no two of them can share a build because
       every configuration differs in its table or its defines. The run order of the tests,
       mutants and proofs now goes by their measured times, which gains under a minute per
       target. On two cores the proof ``gmb_bira_queue_prove_r1c2`` reached its 300 s limit
       once with nothing else on those cores.
   * - Layout build
     - The platform macros have no write mask, so the layout top has no ``func_mask`` port
       and every functional write stores the whole word. The two-port entry's shell sets
       every mask bit of the register file. With a spare column enabled, the layout macro
       models differ from the SRAM model in three fault effects: an address decoder fault
       moves the spare bits with the word, and a coupling fault or a port disturb driven
       from a replaced bit still acts. The shell bench and the layout suite leave these
       cases out. The layout bench matches each macro model to its table entry by ports and
       size, so a table with two entries of the same ports on the same platform macro stops
       elaboration. The two-port entry has one column select, so every step of a
       column-fast order is a wrap to the next row. The layout tests place their port
       disturbs between neighbours away from a wrap, so they run the two-port March C-
       row-fast only. The macro step of the layout leaves a macro in place where its
       neighbours are too close, and a strap across its edge then stops the flow at the
       grid check.
   * - Deliberate netlist bugs
     - A bug job of ``make equivalence-bugs`` passes on any difference with a
       counterexample, wherever it lies, so a row counts only where the real netlist's
       paired job is equal. Row ``concurrent_read_address_inverted`` is planted on the
       lane's read address, which reaches its first register in the collar, so its
       difference shows at the same register as that of ``collar_read_address_swapped``. In
       ``make gatesim`` a log head word left unknown by a bug is reported by the scoreboard
       with its controller and entry, and the entries not read are reported as missing.
   * - Proof harnesses
     - The k-induction proofs of address order and both FIFOs read the units' internal
       registers, so a rename of those registers stops ``make formal`` until the harness
       follows it. Four of the deliberate bugs of ``dv/formal/bugs.tsv`` fail first on a
       helper assertion. The scramble map and the order step of the proofs and the bound
       checkers are one definition (``rtl/gmb_chk_pkg.sv``), so an error in it would pass
       both, while the reference model and the lane bench keep separate definitions.
       ``gmb_apb_miter_fv`` keeps separate reset assumptions, because the proof of mutant
       28 names its files, and the proof files list the register block's files one by one,
       so a new file of that block stops those tasks until it is added. The lane and issue
       unit benches do not compile ``gmb_addr_gen_chk``, so its assertions run in the
       suites only.
   * - Lane bench with the stand-in issue stage
     - The lane bench's stand-in issue stage (``ISSUE=standin``, not run in ``make test``)
       does not follow the two-port order, so on the two-port builds (for example
       ``BUILDS=3:2:1``) both of its runs fail on the concurrent reads. It passes on the
       single-port builds. The four-state simulator in its strict mode refuses that bench,
       because two binds of ``gmb_mem_wrap_bind.sv`` name modules the bench does not compile
       (the analyzer and the repair segment), which it otherwise reports as a warning.
   * - Log drained flag
     - No bound checker states what the diagnosis log's drained flag means (no fail slot or
       pool entry, no log write in flight, the end mark of every lane seen). The scheduler's
       check restates its own enable, and the proofs take the flag as a free input. A
       reading of its sources and two benches outside the repository found no cycle in
       which it reads 1 with a fail still on its way.
   * - Bridge proof and bit skew
     - The proof ``gmb_tck_bridge`` takes every flop at a clock edge on one global step, so
       it does not model a value that changes inside the sampling window of the flops that
       copy it. The held response changes during a ``tck`` copy in one case only: ``rst_n``
       alone while the ``tck`` side still waits for an acknowledge that the reset has not
       yet shown it, where the ``clk`` side answers the cut request again. The abort flag is
       already set then and stays set, so the copy reads ABORTED with read data 0 and no
       head, and the ``tck`` side clears the snapshot valid bit in the same cycle because
       its reset synchronizer has fallen. This follows from reading the RTL and no test
       places such an edge.
   * - Register request cut by ``rst_n``
     - The top-level cases that cut a register request while it is itself high
       (``test_resets.rst_n_across_a_register_request``,
       ``test_apb.tap_request_across_rst_n``) find that moment through the testbench
       hierarchy (``tb_reg_in_flight`` in ``dv/tb/gmb_tb_core.svh``, which ``gmb_tb_prod`` and
       ``gmb_tb_safety`` include), because no port shows it. A rename of the bridge's
       ``bridge_tdr_reg_busy``, ``tck_reg_pending_q`` or ``tck_done``, or of the hierarchy to
       it, breaks the build of those benches.
   * - LOG TDR of an absent controller
     - A TDR has no error path, so a LOG scan can name a controller that the table does not
       build. It reads as an empty log (``VALID`` 0) and nothing is popped, as the
       specification states.
   * - TAP master of the top-level suites
     - Suite ``jtag`` drives the TAP through cocotbext-jtag. The other suites keep a
       bit-banging master, because cocotbext-jtag's ``tck`` runs only during its scans at
       one period, and those suites need the bridge's refresh between scans, pause states
       drawn from the suite's seed, ``trst_n`` between two edges of a scan and ``tck``
       stopped with a request pending.
   * - Register areas
     - The three register areas share one execute stage module (``gmb_regs_stage``), whose
       write data width each area sets. The response register and the read word's OR are
       still written out in each area file.
   * - Suite run times
     - On the full table one ``clk`` cycle costs about 5 to 8 ms of simulation with the
       design idle, so ``full`` takes most of its time in the TAP traffic of its setup and
       log drain.
   * - Deliberate ECC netlist bugs
     - A deliberate bug of ``dv/gate/rtl_bugs.tsv`` that leaves a register unread cannot be
       checked, because the paired reference of the copy drops that register and the job
       stops without a verdict. The ECC rows therefore plant their bugs at a register's
       input. Row ``ecc_decode_gate`` lands on whatever gate the router put two levels up
       the cone of a decode register, so a later layout may move it.
   * - Cover monitors
     - The ECC cover monitors read internal signals of the collar, the wrapper and the
       record by name (for example ``test_inject_q``, ``settings_q`` and ``rec_q``), so a
       rename stops the coverage build until they follow it. The mode a bin counts comes
       from the wrapper's own settings register, so the bins cannot catch a wrong mode, which
       the model comparison of every test does.
   * - Flag monitor
     - Stopping the testbench's ECC flag monitor (``FlagMonitor.stop`` in ``dv/env/ecc.py``)
       after flags have risen failed a layout test with a cancelled task that kept running,
       so the layout suite leaves the monitor to the end of the test. The cause has not been
       found.
