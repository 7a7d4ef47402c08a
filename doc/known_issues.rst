Known issues
============

Each line is a feature not built yet, a failing test, a missed target or a weakness, with
its reason. A release has every feature and no known data corruption or hang.

Features not built yet
----------------------

Every feature of the requirements is built and wired into both shipped tops.

Failing tests
-------------

No test of ``make test`` fails. Every mutant row of ``dv/mutants/mutants.tsv`` is killed
by its named test or proved equivalent by eqy, and none is waived. Row 28's proof was made
before the register block was split (see below).

Missed targets and weaknesses
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and state
   * - 425 MHz with 100 ps of wire margin on the full table
     - ``make synth`` with the full table on this version's RTL (production top at seeds 0,
       1 and 2, safety top at seeds 0 and 1) keeps the 100 ps margin before buffering in
       every group of four runs (worst 20 ps beyond it, the analyzer), and misses it in the
       safety top at seed 0 by 17 ps in the analyzer, which still meets 425 MHz there by 83 ps. That path
       runs from the lane's compare stage through the fail encoder into the queue head's
       match against the new spare columns (``u_loop/head_col_spare_q``). One attempt was
       made on the analyzer group in this version, on the loop's scan, which was the path
       that missed before and now meets. The encoder path has had no attempt. Registering
       the encoder's output ahead of the head match would cut it at the cost of one cycle of
       the verdict, which the March C- target with spares leaves room for (669 of 672
       ``clk`` cycles). Seed 2 of the safety top was not run on this RTL. The groups that missed before (sequencer, registers, scheduler, fuse
       controller, the ``win_gnt`` input, fail pool) meet at every run made (``syn/README.rst``,
       Results). The reduced layout build met both corners on the previous version's RTL
       (``make pnr``) and was not run on this one.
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
       SYNTH_TOPS=gmb_top_safety``, commit ``501d429``), so it was left as it is. The -7 ps of
       the full table at one seed was not run again.
   * - CI time on two cores
     - Not measured on this release. One whole ``.ci/run`` restricted to two cores
       (``taskset``) on an earlier tree took 4,542 s (76 minutes) while other work loaded
       the machine, and this release adds suites ``fail_credit``, ``ctrl1``, ``ctrl3``,
       ``ctrl1_safety``, ``ctrl3_safety`` and ``gate`` and line and branch coverage in the
       unit benches. Most of ``make test`` is the Verilator builds, one per suite
       configuration, which coverage needs. Under load the unit benches came close to their
       time limits with coverage: ``unit_lane`` and ``unit_diag_log`` took 499 s of 900 s,
       ``unit_bira`` 1,286 s of 2,400 s and ``unit_repair`` 1,153 s of 1,800 s.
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
       hierarchy (``tb_reg_in_flight`` in ``gmb_tb_prod`` and ``gmb_tb_safety``), because no
       port shows it. A rename of the bridge's ``bridge_tdr_reg_busy`` or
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
       and every functional write stores the whole word. With a spare column enabled, the
       layout macro models differ from the SRAM model in two fault effects: an address
       decoder fault moves the spare bits with the word, and a coupling fault driven from a
       replaced bit still acts. The shell bench and the layout suite leave these cases out.
       The layout bench matches each macro model to its table entry by size, so a table
       with two entries on the same platform macro stops elaboration.
   * - Layout sign-off
     - The grid step of ``make pnr`` reports nothing and every supply shape is joined after
       routing. No DRC beyond the router's own check and no LVS have been run, and the IR
       drop is that of the flow's default activity. The timer drops the unconditional
       A-to-Y arc that only the fast-corner Liberty gives XOR2 and XNOR2. It is never faster
       than the faster conditional arc but up to 6.2 ps (x2 cells) and 32.3 ps (XOR2x1)
       faster than the slower one, and the worst hold slack through these cells is 51 ps
       against 19.6 ps for the design. The macro step leaves a macro in place where its
       neighbours are too close, and a strap across its edge then stops the flow at the
       grid check.
   * - Equivalence of the layout netlist
     - ``make equivalence`` proves the RTL against the synthesized netlist twice, with
       registers free and with registers paired by name against the RTL rewritten from the
       register record of synthesis, and the synthesized against the routed netlist with
       registers paired. The paired jobs find every deliberate bug of
       ``dv/gate/rtl_bugs.tsv`` and ``dv/gate/netlist_bugs.tsv`` with a counterexample
       (``make equivalence-bugs``: two in copies of the RTL, two in copies of the
       synthesized netlist, two in copies of the routed netlist). The job with registers
       free did not decide the one such copy that it was run on (``synth_inverted_gate``,
       no verdict at its 900 s budget), so only its pass on the real netlist counts. The
       paired RTL job takes on the word of synthesis the register bits that it removed as
       constant or unused (5,965 on this version's netlist) and the 39 that it merged into
       an equal bit, which the free job covers. Glitches on clocks and resets and the
       crossings between ``clk`` and ``tck`` are not checked, and the free job says nothing
       about power-up values. On this version's RTL the first step and its four deliberate
       bugs were run (``make pnr-synth equivalence-rtl equivalence-bugs-rtl``), but not the
       layout, so the second step and its two bugs ran only on the previous version's
       netlists.
   * - Gate-level test length
     - ``make gatesim`` runs suite ``gate`` on the synthesized netlist to its end, but the
       four-state simulator runs the netlist at about 3 to 12 ``clk`` cycles a second with
       the cocotb library loaded (about 100 without it), so the test is limited to March C-
       over rows 0 to 15 of the four macros (4,425 ``clk`` cycles).
   * - Formal proofs
     - The address-order harness drives the address generator from a model of the
       sequencer's element control, not the RTL sequencer, because a proof over the whole
       issue stage with a free program did not finish in 15 minutes. The k-induction proofs
       of address order and both FIFOs read the units' own registers, so a rename of those
       registers stops ``make formal`` until the harness follows it. The collar is proved at
       one geometry (12 words x 8 bits, mux 2, read latency 2). Four of the six deliberate
       bugs of ``dv/formal/bugs.tsv`` fail first on a helper assertion. ``make model`` runs
       the Murphi model of the fail path with one own credit per lane and a pool of two, not
       the design's counts. At the counts of L = 0 (two and four) it was run by editing the
       constants only with lane 0 running six cycles and lane 1 one, which holds the case of
       the design review (6,496,158 states in 246 s on two threads, no error), because runs in
       which both lanes can want the pool did not finish in five minutes. Why the smaller
       counts carry over is argued in ``dv/protocol/README.rst``, not proved.
   * - Coverage points not analysed
     - ``gmb_apb.sv`` is the one file under 90 % of its branches (77.8 %), from the listed
       ``APB_HELD`` points. The lane unit bench leaves the wrapper's window reset
       unconnected, so its collar checker sees it asserted. The arm of an infinite lower key
       in the merge compares of ``gmb_diag_group`` and ``gmb_diag_log`` had no count because
       the simulator places the count of an ``if`` arm after its statements, and a ``return``
       there becomes a jump past it. With one exit the arm counts 1,512,516 in
       ``gmb_diag_group`` and 75,683 in ``gmb_diag_log`` in the run at depth 4, link 0 and
       seed 1 of the ``diag_log`` unit bench with coverage, and its two rows left the list of
       unreached points. The arms of ``gmb_bira_loop`` that declare a must-repair
       unrepairable are reached by the analyzer unit bench and suite ``bira``, and the two
       that cannot be reached were removed (``dv/README.rst``). The last ``make coverage``
       found one point neither hit nor listed, a ``RUN_CTRL`` write with neither ``START``
       nor ``ABORT``. The access bench now makes that write, but ``make coverage`` has not
       been run again since.
   * - Proof of mutant 28 on the split register block
     - Row 28 of ``dv/mutants/mutants.tsv`` keeps the eqy proof made on the register block
       before it was split into its areas. Run again on the split block, the same command had
       proved 7,967 of its 8,276 partitions when it was stopped after about 55 minutes, with
       the APB outputs among those left open, and with the areas as black boxes it ended
       without a proof. The row is not run. The rule the proof rests on, a response two
       cycles after an accept, is checked by the access bench's ``test_regs``.
   * - Scheduler flags
     - The scheduler's registered flags of its pending, charged and due sets equal their ORs
       only while a finishing lane has at least one run cycle of wait left (assertion
       ``finish_in_time``). The checker asserts each flag against its OR in simulation, and a
       cycle-by-cycle comparison with the earlier scheduler found no difference, but neither
       is a proof.
   * - Suite run times
     - On the full table one ``clk`` cycle costs about 5 to 8 ms of simulation with the
       design idle, so ``full`` takes most of its time in the TAP traffic of its setup and
       log drain.
