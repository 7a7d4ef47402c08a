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
   * - Redundancy analyzer, repair chain, fuse controller
     - Not built. ``mem_spare_row_en`` and ``mem_spare_col_en`` are driven low, the eFuse
       requests stay low, and every wrapper reports its repair as loaded, so
       ``func_stall`` has no repair term yet.
   * - Safety build (``gmb_top_safety``): APB4 port, power-up self-test, online
       transparent test, ``safety_error``, ``win_req`` and ``win_gnt``
     - Not built. Only the production build exists. The specification fixes their rules.
   * - Power-up start rank
     - The table generator numbers the rank in table order. The rank computed by
       simulating the start rule comes with the power-up run.
   * - Synthesis, layout and equivalence targets (``make synth``, ``make pnr``)
     - Not written. ``syn/`` holds no constraints or layout settings yet.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - suite ``repair_stall``, test ``func_rst_n_stall``
     - ``func_stall`` stays low while ``func_rst_n[c]`` is asserted. The specification
       raises it until the repair is loaded again, and the repair chain that loads it is
       not built. The suite is flagged as a known issue in ``dv/tests/suites.yaml``.

Missed targets and weaknesses
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and state
   * - 425 MHz at the ASAP7 slow corner
     - Not measured for the whole design. Trial syntheses of one issue stage with its data
       generator and of one controller with 16 lanes met 2,353 ps with 35 ps and 6 ps of
       estimated slack when optimised for area. These were not kept as make targets.
   * - CI time
     - ``make test`` takes longer than the ten minutes CI aims at: 865 s on eight cores in
       the last ``.ci/run``, before ``make mutants``. The full-table suite and the register
       accesses through the TAP dominate (a ``REG_ACCESS`` scan at 50 MHz ``tck`` costs
       several hundred ``clk`` cycles of simulation).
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
     - ``test_sram_model.read_latency_and_x`` and ``test_sram_model.random_faults_repaired``
       run on the four-state simulator only and are skipped, with the reason, on Verilator.
   * - ABORTED at the TDR
     - The ABORTED answer of a stale request after ``rst_n`` is checked on the bridge's own
       signals in the access unit bench, not through a TDR capture.
   * - Clock-domain crossing constraints
     - The bridge's request bus (about 50 bits) and response bus (about 296 bits) cross as
       held buses and need a maximum delay of one period of the faster clock. The
       constraint is not written.
   * - Fail FIFO margin
     - A fail FIFO reports low from two entries at every link depth, so a lane whose fails
       come faster than one per few cycles stops the run clock often. The log and the run
       cycle count are unchanged, only the ``clk`` time grows.
   * - Restart within 2L ``clk`` cycles of an ABORT
     - Fixed in the scheduler, and checked by a directed run kept outside the repository.
       No committed test reaches the window, because the TAP cannot place two accesses
       that close. It will be tested through the APB port of the safety build.
