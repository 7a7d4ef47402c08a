Known issues
============

Each line is a feature not built yet, a failing test, a missed target or a weakness, with
its reason. A release has every feature and no known data corruption or hang.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and state
   * - Layout and equivalence (``make pnr``)
     - Not written. ``make synth`` synthesizes and times both tops (``syn/README.rst``), but
       no placement, routing, hold analysis, fast corner, equivalence check or gate-level
       simulation has been run.

Failing tests
-------------

No test fails, and every mutant row of ``dv/mutants/mutants.tsv`` is killed, proved
equivalent by eqy or waived with its reason (row 10).

Missed targets and weaknesses
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and state
   * - 425 MHz at the ASAP7 slow corner
     - ``make synth`` on the full table still misses 2,353 ps before buffering in the
       analyzer, after two attempts on that unit. Both attempts met on its search, which
       missed by 95 ps, and the and-or selects were kept. The group now misses on the path
       from the must-repair loop into its queue (``u_loop/entry_cols_q`` to
       ``u_queue/slot_q``), by 230 ps in production and 214 ps in safety in the last run,
       and by 7 ps at best in an earlier run of the same queue and loop RTL. The fail slots
       miss by 15 ps in production in the last run (best 220 ps of slack), behind an
       unbuffered net of high fan-out. The synthesis tool's layout estimate meets the clock
       by 6 ps and 19 ps. No layout, hold or fast corner analysis has been run.
   * - CI time
     - ``.ci/run`` took 1,731 s on eight cores with an empty ``HOME`` (7,044 s of CPU time),
       against the ten minutes CI aims at. ``make test`` took 1,068 s, which is the ``full``
       suite alone, and lint, elab and ``make mutants`` took the rest. On two cores the CPU
       time alone would take about an hour.
   * - TAP master of the top-level suites
     - The suites drive the TAP with their own bit-banging master instead of
       cocotbext-jtag, because that driver reseeds Python's global random generator, owns
       ``tck`` as a gated clock and cannot choose ``GO`` or ``POP`` from bits already
       captured. cocotbext-jtag drives the TAP in the access unit bench.
   * - Full table under Verilator
     - The ``full`` suite runs on the four-state simulator only. Verilator specializes every
       wrapper, lane, collar and SRAM model for its macro's parameters, so the 128 macros give
       257 MB of C++ against 13 MB for the small table. Generating it took 9 minutes and
       compiling it 39 minutes on three jobs of a loaded machine, past the runner's 30 minute
       limit for a build. The other suites build in two to five minutes.
   * - Coverage
     - Line and branch coverage is collected by ``make sim SIM=verilator COVERAGE=1`` into
       ``build/coverage/``, not in CI. The ``faults`` suite alone reached 79 % of the line
       points and 80 % of the branch points of the design and the testbench.
   * - Tests that need X
     - ``test_sram_model.read_latency_and_x``, ``test_sram_model.random_faults_repaired``
       and ``test_repair.access_after_func_rst`` run on the four-state simulator only and
       are skipped, with the reason, on Verilator.
   * - ABORTED at the TDR
     - The ABORTED answer of a stale request after ``rst_n`` is checked on the bridge's own
       signals in the access unit bench, not through a TDR capture.
   * - Fail FIFO margin
     - A fail FIFO reports low from two entries at every link depth, so a lane whose fails
       come faster than one per few cycles stops the run clock often. The log and the run
       cycle count are unchanged, only the ``clk`` time grows.
   * - Online settings across reset domains
     - The online engine's window state is reset only when ``rst_n`` and ``func_rst_n[c]``
       are both asserted, but its settings and the run-active level come from flops on
       ``rst_n``. When ``rst_n`` alone is asserted they change asynchronously to ``clk``. The
       engine takes settings only when it requests a window and the reset levels reach it
       through synchronizers, so no failure is known, but the crossing has not been
       analysed with a CDC tool.
   * - Suite run times
     - ``full`` takes about 1,700 s alone and ``powerup`` 500 to 590 s, against the few
       minutes a suite aims at. On the full table one ``clk`` cycle costs about 8 ms of
       simulation with the design idle, and a drain of the log through the LOG TDR about
       2,000 cycles per entry. Running ``full`` on eight simulator threads took as long as
       on one. The TAP master, the clocks, the watchdog and the SRAM model's fault loops
       were made cheaper, which cut five suites run side by side with the earlier
       testbench by 1.4 to 2.5 times, with the same time-stamped simulation logs.
