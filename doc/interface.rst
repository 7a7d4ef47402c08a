Gerbil-MBIST interface specification
====================================

Gerbil-MBIST tests, diagnoses and repairs up to 128 single-port and two-port SRAM macros
under up to eight controllers. Every macro sits in its own wrapper (``gmb_mem_wrap``), which holds
the collar and a complete test lane, so every macro under test receives one March
operation per run cycle independently of the others. A hub (``gmb_hub``) holds the
test access, the scheduler and the controllers. Both meet on one link per macro. The
production top ``gmb_top_prod`` is reached through an embedded IEEE 1149.1 TAP. The
safety top ``gmb_top_safety`` adds an APB4 port, power-up self-test, windowed online
test and a fault report.

This document specifies what is seen at the ports and registers. Where it gives a
cycle count, a verification model must reproduce it exactly.

Builds and parameters
---------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_MACROS``
     - 128 (full table)
     - number of macros, 1 to 128
   * - ``NUM_CTRLS``
     - 8 (full table)
     - number of controllers built, 1 to 8, the table's ``NUM_CTRLS``
   * - ``MACRO_CFG``
     - ``gmb_table_full_pkg::MACRO_CFG``
     - the macro table, one ``gmb_macro_cfg_t`` entry per macro
   * - ``LINK_STAGES``
     - 1
     - pipeline stages in each direction of every hub to wrapper link, 0 to 3
   * - ``LOG_DEPTH``
     - 64
     - entries of each controller's fail log, 4 to 128
   * - ``BUDGET_RESET``
     - 16'hFFFF
     - reset value of the power budget register
   * - ``IDCODE``
     - 32'h1B15_0001
     - value of the IDCODE register, set by the integrator (bit 0 must be 1)

The macro table is a constant written by ``scripts/gmb_table.py`` from a macro list.
The list gives ``ports`` (default 1) and may give ``weight_concurrent``, which defaults to
twice the weight, at most 255, for a two-port macro.
Its package gives ``NUM_MACROS``, ``MACRO_CFG``, ``BUDGET_RESET`` and ``NUM_CTRLS``, the
highest ``ctrl`` of its entries plus one. The generator also writes each table, ranks
included, as JSON (``rtl/cfg`` for the shipped tables, ``dv/tables`` for the test
tables). The block builds controllers 0 to ``NUM_CTRLS`` - 1, each with its program store, fail log and, in the safety build, online
engine. A controller below ``NUM_CTRLS`` that serves no macro is still built, so a table
with macros on controllers 0, 1, 3 and 5 builds six controllers. A controller at or above
``NUM_CTRLS`` is absent (see Registers). Elaboration fails when ``NUM_CTRLS`` is outside
1 to 8 or not above every ``ctrl`` of the table.

Every entry holds the fields below.

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Meaning
   * - ``ctrl``
     - 0 to 7
     - controller serving the macro, at most 16 macros per controller
   * - ``depth``
     - 64 to 16,384
     - words, a whole number of rows (need not be a power of two)
   * - ``width``
     - 8 to 144
     - data bits, or raw bits W of an ECC entry
   * - ``data_width``
     - 0, or 8 to 135
     - 0 for a macro without ECC, else the data bits D of an ECC entry (see ECC-protected macros)
   * - ``col_mux_log2``
     - 0 to 3
     - column mux 1, 2, 4 or 8
   * - ``spare_rows``, ``spare_cols``
     - 0 to 2
     - spare rows and spare columns
   * - ``read_latency``
     - 1 or 2
     - cycles from a read request to its data (RL)
   * - ``ports``
     - 1 or 2
     - single-port macro, or two-port macro with one write port and one read port (see Two-port macros)
   * - ``weight``
     - 1 to 255
     - power weight charged against the budget while the macro is tested
   * - ``weight_concurrent``
     - ``weight`` to 255
     - power weight of a two-port macro in a run whose program has concurrent reads (see Scheduler), equal to ``weight`` for a single-port macro
   * - ``powerup``
     - 0 or 1
     - tested by the power-up run (safety build)
   * - ``rank``
     - 0 to 127
     - start rank, unique per table, computed by the generator
   * - ``scramble``
     - see Addressing
     - physical to logical address map

Top-level ports
---------------

All ports are on ``clk`` except the TAP, which is on ``tck``. ``rst_n`` and
``func_rst_n`` are asserted asynchronously and released synchronously inside the block.
``trst_n`` is not synchronized, so it must be released with ``tms`` high, synchronously to
the falling edge of ``tck`` or while ``tck`` is stopped. Per-macro buses are packed arrays
indexed by macro, ``DATA_W`` = 144 and ``ADDR_W`` = 14 bits wide for every macro. Bits
above a macro's own width or address range are ignored on inputs, and driven 0 on outputs
wherever the output is defined (the macro pins in a cycle with a request, ``func_rdata``
in the cycle of its data).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - system clock, 425 MHz
   * - ``rst_n``
     - in
     - 1
     - test logic reset, active low
   * - ``func_rst_n``
     - in
     - ``NUM_CTRLS``
     - reset of the functional logic that owns controller c's macros
   * - ``tck``, ``tms``, ``tdi``, ``trst_n``
     - in
     - 1 each
     - TAP, ``tck`` up to 50 MHz, asynchronous to ``clk``
   * - ``tdo``, ``tdo_en``
     - out
     - 1 each
     - TAP data out, changed on the falling edge of ``tck``, enabled in Shift-IR and Shift-DR
   * - ``fuse_rd_req``, ``fuse_rd_addr``
     - out
     - 1, 8
     - eFuse word read request
   * - ``fuse_rd_ack``, ``fuse_rd_data``
     - in
     - 1, 32
     - eFuse read acknowledge and data
   * - ``fuse_pgm_req``, ``fuse_pgm_addr``, ``fuse_pgm_bit``
     - out
     - 1, 8, 5
     - eFuse bit program request
   * - ``fuse_pgm_ack``
     - in
     - 1
     - eFuse program acknowledge
   * - ``ctrl_done``, ``ctrl_pass``
     - out
     - ``NUM_CTRLS`` each
     - per-controller run done and pass
   * - ``func_ce``, ``func_we``
     - in
     - N each
     - functional chip enable and write enable (the write port of a two-port macro)
   * - ``func_addr``
     - in
     - N x 14
     - functional address
   * - ``func_wdata``, ``func_mask``
     - in
     - N x 144 each
     - functional write data and write mask (``mask[i]`` = 1 writes bit i)
   * - ``func_re``, ``func_raddr``
     - in
     - N, N x 14
     - functional read enable and read address of a two-port macro, ignored for a single-port macro
   * - ``func_rdata``
     - out
     - N x 144
     - read data to the owner, equal to ``mem_rdata``, or the corrected data of an ECC entry
   * - ``func_ecc_corrected``, ``func_ecc_uncorrectable``
     - out
     - N each
     - class of a functional read of an ECC entry, with its ``func_rdata`` (see ECC-protected macros)
   * - ``func_stall``
     - out
     - N
     - the macro does not accept a functional request
   * - ``mem_ce``, ``mem_we``, ``mem_addr``, ``mem_wdata``, ``mem_mask``
     - out
     - as the functional side
     - macro pins
   * - ``mem_re``, ``mem_raddr``
     - out
     - N, N x 14
     - read port of a two-port macro, driven 0 for a single-port macro
   * - ``mem_rdata``
     - in
     - N x 144
     - macro read data (of the read port on a two-port macro)
   * - ``mem_spare_row_en``, ``mem_spare_row_addr``
     - out
     - N x 2, N x 2 x 14
     - spare row k replaces physical row ``mem_spare_row_addr[k]`` while enabled
   * - ``mem_spare_col_en``, ``mem_spare_col_addr``
     - out
     - N x 2, N x 2 x 8
     - spare column k replaces data bit ``mem_spare_col_addr[k]`` (all its bit lines) while enabled

The safety top adds the APB4 slave (``PSEL``, ``PENABLE``, ``PWRITE``, ``PADDR`` 12 bits,
``PWDATA`` and ``PRDATA`` 32 bits, ``PSTRB``, ``PPROT``, ``PREADY``, ``PSLVERR``),
``safety_error`` per controller (``NUM_CTRLS`` bits), and ``win_req`` and ``win_gnt`` per macro.

Macro pins
----------

The pins of a two-port macro are given in Two-port macros. The rest of this section is
written for a single-port macro.

The macro samples ``mem_ce``, ``mem_we``, ``mem_addr``, ``mem_wdata`` and ``mem_mask`` on
the rising edge of ``clk``. A read sampled on edge k returns its word on ``mem_rdata``
after edge k + RL - 1, for one cycle. ``mem_rdata`` is undefined in every other cycle.
A write changes only the bits whose mask bit is 1. Test writes always use a full mask
(every bit below the macro's width).

While ``mem_spare_row_en[k]`` is 1, every access to physical row ``mem_spare_row_addr[k]``
uses spare row k instead. While ``mem_spare_col_en[k]`` is 1, data bit
``mem_spare_col_addr[k]`` of every word uses spare column k instead. Where a spare row
and a spare column meet, the macro has a cell of its own, so a spare column also
replaces its data bit inside a spare row.

A masked write is steered bit by bit in the same way. Each bit whose mask bit is 1 is
written to the cell that a read of that bit uses (the spare row's cell in a replaced row,
the spare column's cell in a replaced data bit, the crossing cell where both apply), and
every bit whose mask bit is 0 reads as before. The cells of a spare are undefined until
they are written, so a bit that a masked write leaves out of a spare stays undefined.

When both spare rows are enabled on one physical row, spare row 0 replaces it and spare
row 1 is not used. Two spare columns enabled on one data bit follow the same rule. The
cells of spare 1 are undefined from the moment spare 0 leaves that row or data bit until
they are written. The analyzer counts both spares of such a pair as in use, so a failing
cell in that row or data bit can be covered only by a free spare of the other kind.

Functional side and collar
--------------------------

While ``func_stall`` is low, the functional pins drive the macro pins combinationally.
While ``func_stall`` is high, a functional request is not performed and the owner must
hold it until the stall falls. ``func_rdata`` carries ``mem_rdata``, except on an ECC entry
(see ECC-protected macros).

A functional request is performed on a rising edge of ``clk`` exactly when ``func_stall``
is low just before that edge, and a request present while it is high reaches neither port.
A request held through a stall is therefore performed on the first edge after the stall
falls, that is at the end of the first cycle in which ``func_stall`` is low again, and an
owner that removes it after that edge has it performed exactly once. A read performed on
edge k returns its word on ``func_rdata`` after edge k + RL - 1, for one cycle, as in
Macro pins. This holds at both ends of a stall, so a read performed on the last edge
before ``func_stall`` rises returns its word at its latency although ``func_stall`` is
high by then. A write and a read that the owner of a two-port macro presents in the same
cycle are performed on the same edge. Outside test mode and open windows, the macro pins
carry no request on either port while ``func_stall`` is high.

``func_stall`` of a macro is high:

* while the macro is in test mode, that is from the second ``clk`` cycle after the START
  of a run that selects it (at the latest ``LINK_STAGES`` + 3 cycles after START is
  accepted, and always before its first test operation) until its lane finishes. In the
  safety build the online engines can hold a START (see Online transparent test), and the
  times then count from the end of the hold;
* while its repair is not loaded (a macro with spares, after ``func_rst_n`` of its
  controller until the repair chain has loaded it, see Repair chain and fuses);
* in the safety build, while an online window of the macro is open (see Online
  transparent test);
* in the safety build, for a macro flagged ``powerup``, from the assertion of
  ``func_rst_n`` of its controller until its own test in the power-up run has returned
  its weight (see Power-up run).

In test mode no functional input reaches any macro pin, whatever the functional pins do.
A macro that is not selected by the run stays on its functional pins throughout. For a
two-port macro, ``func_re`` and ``func_raddr`` drive ``mem_re`` and ``mem_raddr`` under the
same rule, and ``func_stall`` holds both functional ports.

Programs
--------

A program is a list of 1 to 8 elements. An element is one 32-bit word.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``dir``
     - 0 up, 1 down, 2 either, 3 pause
   * - 4:2
     - reserved
     - write 0
   * - 7:5
     - ``op_count``
     - operations per address, 1 to 6 (ignored in a pause)
   * - 19:8
     - ``arg``, operations
     - operation k in bits 2k+9:2k+8 (bit 2k+8 ``invert``, bit 2k+9 ``write``)
   * - 31:20
     - ``arg``, concurrent reads
     - concurrent read of operation k in bits 2k+21:2k+20 (bit 2k+20 its polarity, bit 2k+21 its enable), see Two-port macros
   * - 31:8
     - ``arg`` of a pause element
     - the pause length in run cycles

An operation reads (``write`` = 0) or writes (``write`` = 1) the background word (``invert``
= 0) or its complement (``invert`` = 1). In March notation r0 is a read of the
background, w1 a write of its complement. A non-pause element applies its operations
in order to one address, then to the next, over every address of the range in the
element's direction. An either element runs up, or down when ``RUN_CFG.EITHER_DOWN``
is set. A pause element runs once and occupies ``arg`` run cycles (an ``arg`` of 0 counts
as 1).

Two programs are built in, exactly as the reference article "March algorithm: March X
and March C-" (section 3) gives them. Note that its March X has three ascending elements
and no descending element or final read.

.. list-table::
   :header-rows: 1

   * - Program
     - Elements
     - Operations
   * - March C- (``ALGO`` = 0)
     - either(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) either(r0)
     - 10 per word
   * - March X (``ALGO`` = 1)
     - up(w0) up(r0,w1) up(r1,w0)
     - 5 per word
   * - two-port March C- (``ALGO`` = 3)
     - either(w0) up(r0,w1:r0) up(r1,w0:r1) down(r0,w1:r0) down(r1,w0:r1) either(r0)
     - 10 per word, and a concurrent read with every write of elements 1 to 4 on a two-port macro

In the two-port March C-, w1:r0 is a write of the complement that carries a concurrent
read of the background (see Two-port macros). Its element words are 0x0080_0C40 and
0x00C0_0940 for up(r0,w1:r0) and up(r1,w0:r1), and 0x0080_0C41 and 0x00C0_0941 for the
descending pair. On a single-port macro it runs exactly as March C-.

``ALGO`` = 2 runs the loadable program of each controller's own store. Walking
backgrounds repeat the whole program, pause elements included, once per pass (see
Backgrounds). Reserved bits of an element word are ignored. A selected macro with nothing
to issue (an empty range and no pause) is started and holds its weight like any other.

Addressing
----------

A macro of depth D and column mux M has R = D / M physical rows. A physical position is
a row r (0 to R - 1) and a column select c (0 to M - 1). A run covers rows
``ROW_FIRST`` to min(``ROW_LAST``, R - 1) of every selected macro, with every column
select. A macro whose clipped range is empty runs its pause elements only.

Up order with ``COL_FAST`` = 0 (row-fast) steps r fastest:
(first, 0), (first + 1, 0), ... (last, 0), (first, 1), ... (last, M - 1).
With ``COL_FAST`` = 1 (column-fast) c steps fastest: (first, 0), (first, 1), ...
(first, M - 1), (first + 1, 0), ... Down order is the exact reverse of up order.

The scramble entry maps a physical position to the logical address on the macro pins.
With k = ``row_bits`` (0 to 8, 2^k divides R) and m = log2(M):

* logical row bit j for j < k is ``r[row_sel[j]] ^ row_inv[j]``, and equals ``r[j]`` for j >= k;
* logical column bit j for j < m is ``c[col_sel[j]] ^ col_inv[j]``;
* the logical address is logical row x M + logical column.

``row_sel`` (first k entries) and ``col_sel`` (first m entries) are permutations, so the
map is a bijection on the range of any depth. A 1,536-word macro at column mux 8 has 192
rows, so k is at most 6. In a macro list ``row_inv`` and ``col_inv`` are masks (bit j for
logical bit j), and an absent ``row_sel`` or ``col_sel`` is the identity.

Backgrounds
-----------

Data bit i at column select c lies on physical bit line b = i x M + c. For a position
(r, c) the background bit i is:

.. list-table::
   :header-rows: 1

   * - ``BG``
     - Name
     - Bit i
   * - 0
     - solid
     - 0
   * - 1
     - checkerboard
     - (b + r) mod 2
   * - 2
     - row stripes
     - r mod 2
   * - 3
     - column stripes
     - b mod 2
   * - 4
     - walking 1
     - 1 when i = p, else 0
   * - 5
     - walking 0
     - 0 when i = p, else 1

Here r and c are physical. Walking backgrounds run P passes of the program, P =
``WALK_PASSES`` or the macro's width when ``WALK_PASSES`` is 0 or larger than the width.
Pass p (0 to P - 1) uses walking position p. Other backgrounds run one pass with
position 0. An operation's data is the background XOR ``invert`` over every bit below the
macro's width. A read miscompares in bit i when the read bit differs from that value.

Run timing
----------

A run advances in run cycles, numbered from 0 at the start of the run. Every operation,
compare, stamp and start or finish of a lane is defined in run cycles. The run clock
enable is low in some ``clk`` cycles (see Stop and resume), so run cycles and ``clk``
cycles need not coincide. The figures below use RL for the macro's read latency and L
for ``LINK_STAGES``.

.. list-table::
   :header-rows: 1

   * - Event
     - Run cycle
   * - the scheduler starts a lane
     - s (see Scheduler)
   * - the lane's first operation issues
     - s + 2
   * - every later operation issues
     - one run cycle after the previous one, with no gap at element, direction or pass boundaries
   * - a pause element of length P
     - occupies P run cycles in the operation sequence
   * - a read issued in run cycle i miscompares, a concurrent read included
     - its fail entry has stamp i + RL + 5 (i + RL + 6 on an ECC entry)
   * - the lane finishes
     - F = e + RL + 6 (e + RL + 7 on an ECC entry), where e is the run cycle of its last operation or last pause cycle, or s + 1 for a lane with nothing to issue
   * - its weight returns to the free budget
     - F + 2L + 3
   * - the run ends
     - E = the largest return cycle of the run's lanes, or 0 when the run selects no macro

``RUN_CYCLES`` reads the run cycle count, which stops at E.

Besides a stop (see Stop and resume), the scheduler holds the run clock enable low
between run cycles r and r + 1 for k + 1 ``clk`` cycles when k weights (k >= 1) return in
run cycle r + 1, and, while a selected macro is still pending, for two more ``clk`` cycles
when a macro starts in run cycle r or a weight returns in run cycle r + 1, so that its next
decision sees the new free budget. An operation issued in run cycle i is on the macro pins
in the ``clk`` cycle of run cycle i + 1. These cycles cost no run cycle, and the ``clk``
figures of Targets include them.

The run starts when a write of ``RUN_CTRL.START`` is accepted. Each controller then
loads its program and the run settings into its selected wrappers before run cycle 0.
For March C- on a single macro of N words at RL 2, run start to ``ctrl_done`` takes at
most 10N + 32 ``clk`` cycles (measured by ``make test``).

Scheduler
---------

The budget is captured from ``BUDGET`` at START. A budget of 0 sets no limit, because
every effective weight is then 0. A macro's effective weight is the
smaller of its charged weight and the budget, so a macro heavier than the whole budget runs
alone. The charged weight is ``weight_concurrent`` for a two-port macro whose controller
runs a program with concurrent reads, and ``weight`` otherwise. A controller runs a
program with concurrent reads when ``ALGO`` is 3, or when ``ALGO`` is 2 and its store, as
it stands at START, holds an element among the first ``elem_count`` that is not a pause
and has an operation k below its ``op_count`` whose ``write`` bit and concurrent-read
enable are both 1. The power-up run charges ``weight``. The free budget in run cycle r is the budget less the effective weights of every
started macro whose return cycle is later than r.

In every run cycle r from 0 until no macro is pending, the scheduler starts at most
one macro: the first pending macro in (``rank``, macro index) order whose effective weight
is at most the free budget in run cycle r. Every selected macro is pending from START
until it starts.

Fail log
--------

Every failing read produces one fail entry. Each controller keeps a log of
``LOG_DEPTH`` entries. Entries enter a controller's log in (stamp, macro index) order,
which fully defines the log. Nothing is lost or repeated. START does not clear the log, so
a run's entries follow those not yet popped.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``macro``
     - 7
     - macro index
   * - ``stamp``
     - 32
     - run cycle of the compare (see Run timing)
   * - ``addr``
     - 14
     - logical address on the macro pins
   * - ``row``, ``col``
     - 14, 3
     - physical row and column select
   * - ``elem``, ``op``
     - 3, 3
     - element index in the program and operation index in the element, from 0
   * - ``bg``
     - 3
     - background
   * - ``walk``
     - 8
     - walking position of the pass
   * - ``fail_bits``
     - 144
     - bit i set when data bit i miscompared
   * - ``concurrent``
     - 1
     - the failing read was a concurrent read (see Two-port macros)
   * - ``syndrome``
     - 9
     - syndrome of the read, 0 in raw mode and for an entry without ECC (see ECC-protected macros)
   * - ``class``
     - 2
     - class of the read: 0 none, 1 corrected, 2 uncorrectable
   * - ``info``
     - 1
     - the entry records a corrected read and is not a fail

This is the bitmap form. A tester draws the physical fail map from ``row``, ``col`` and
``fail_bits`` with the bit line rule of Backgrounds, without the scrambling table.

Stop and resume
---------------

When a controller's log or a lane's internal fail buffer cannot take what may still
arrive, the run clock enable is held low for the whole block and ``RUN_STATUS.STOPPED``
reads 1. Operations in flight and time in run cycles stop together. As entries are popped
from the log, the run clock resumes with the operation after the last one issued.

``RUN_STATUS.STOPPED`` also reads 1 while a controller's log is full and fail entries of
the run wait at that controller for room, whether or not lanes still run. This holds
after every lane has finished as well, when the run waits for pops with ``ACTIVE`` 1 and
the controller's ``ctrl_done`` low. In this case the flag follows the condition (log
full and an entry waiting) two ``clk`` cycles later. It reads 0 from the cycle after an
abort is taken, because the abort drops those entries.

A stopped run is the unbroken run with time stopped. It issues the same operations in
the same run cycles and gives the same log, entry by entry, the same stamps and the same
``RUN_CYCLES`` as a run with an unbounded log. Only ``clk`` time differs, so a retention
fault, which depends on time, can show differently in a stopped run.

The lane's fail buffer is the fail FIFO of its wrapper. It raises ``fifo_low`` when it
holds two or more entries after a ``clk`` cycle, and the run clock enable of every lane
is then low from 2L + 1 ``clk`` cycles after the rise of ``fifo_low`` (L for
``LINK_STAGES``, and one cycle for the wrapper's down stage) until 2L + 1 cycles after its
fall. The FIFO holds 2L + 4 entries, so
every entry pushed before the stop reaches the lane finds room. A controller's
full log stops the run through the same path, because the merge then pops nothing, no
credit returns (see Fail credits) and the FIFO of a failing lane fills.

A lane that holds its controller's credit pool sends one fail entry in every ``clk``
cycle, so one macro per controller that fails on every read never stops the run clock
before its controller's log is full once its lane holds the pool. The lowest busy lane
of a controller is granted the pool when its run starts, and another lane that fails takes it over
at its first fails, with the bound of lost cycles given in Fail credits. The run clock
can still stop in these cases:

- several macros of one controller fail in the same cycles, because the log takes one
  entry per ``clk`` cycle;
- a lane without the pool fails in more than two run cycles within a credit round trip,
  for example at its first fails while the pool is handed over to it (see Fail credits);
- the log is full.

Run results
-----------

``ctrl_done[c]`` and ``ctrl_pass[c]`` are cleared at START. ``ctrl_done[c]`` rises once every
selected macro of controller c has returned its weight, every fail entry of those
macros is in the log and the analyzer verdict of each is ready (see Redundancy
analysis). A controller with no selected macro raises ``ctrl_done`` and ``ctrl_pass`` within a
few cycles of START. ``ctrl_pass[c]`` rises with ``ctrl_done[c]`` when none of those macros
logged a fail (an info entry of an ECC entry is no fail). ``RUN_STATUS.ACTIVE`` falls once every controller is done.
``MACRO_DONE`` and ``MACRO_FAIL`` give go/no-go per macro.

``RUN_CTRL.ABORT`` ends an active run. Lanes stop issuing within a few cycles, fail
entries not yet in a log are dropped, every macro leaves test mode, every ``ctrl_done``
rises, ``ctrl_pass`` stays low for every controller that had a selected macro that was not
yet done, and ``RUN_STATUS.ABORTED`` reads 1 until the next START. ``RUN_STATUS.ACTIVE``
stays 1 for 2L + 5 ``clk`` cycles after the abort, while fail entries of the aborted run
that are still on the links are dropped, so a START in that time is refused with
``RUN_ACTIVE``. Entries that reached a log before the abort stay in it.

Two-port macros
---------------

A macro with ``ports`` = 2 has one write port and one read port on ``clk``. Its depth,
width, column mux, spares, read latency and scrambling take the same ranges and rules
as for a single-port macro, and the spare pins repair both ports. The write port writes
masked words through the spares as Macro pins gives, and the read port reads through the
same spares, crossing cells included. A crossing cell belongs to one word, so the rule
below for a write and a read of another address holds for it as well.

Pins
~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Pins
     - Behaviour
   * - write port
     - ``mem_ce``, ``mem_we``, ``mem_addr``, ``mem_wdata``, ``mem_mask``
     - writes the masked bits of ``mem_addr`` on the rising edge where ``mem_ce`` and ``mem_we`` are both 1, and does nothing otherwise
   * - read port
     - ``mem_re``, ``mem_raddr``, ``mem_rdata``
     - a read of ``mem_raddr`` sampled with ``mem_re`` = 1 on edge k returns its word on ``mem_rdata`` after edge k + RL - 1, for one cycle

In a cycle with a write and a read of another address, the read returns the contents
from before that edge, with every effect that a read alone would have, and the write
and every effect that it causes land after the edge. This holds for every fault kind of
the testbench's SRAM models. What the macro returns when both ports meet on one address
in one cycle is the macro's own behaviour. The collar passes functional requests to the
macro unchanged, so the owner decides whether that happens, and the test never issues it.

A single-port macro drives ``mem_re`` and ``mem_raddr`` to 0 and ignores ``func_re`` and
``func_raddr``. On a two-port macro, ``func_rdata`` carries ``mem_rdata`` of the read port.

Test operations
~~~~~~~~~~~~~~~

In a run, every write of a two-port macro is issued on the write port and every read on
the read port, so a program runs on it as on a single-port macro, one operation per run
cycle, with the same run timing. A write operation whose concurrent-read enable is 1
also carries a concurrent read. In the write's run cycle the read port reads the next
position of the element's order, that is, the position that the element visits after
the write's position. Its expected word is the background of the current pass at the
position read, XOR the concurrent read's polarity, over every bit below the width. A
write at the element's last position has no next position and issues no concurrent read.
Neither does a write on a single-port macro, a read operation, or a pause. Concurrent
reads are the only extra accesses. Every element still applies its operations to every
position of its range exactly once, in its order.

The next position is defined by the order alone. Inside a column select's run of rows
with ``COL_FAST`` = 0 it is the adjacent row, a cell on the same bit lines, and inside a
row with ``COL_FAST`` = 1 it is the adjacent column select, a cell on the same word line.
At a wrap of the order (row-fast from the last row of the range to the first row of the
next column select, column-fast from the last column select of a row to the first of
the next row) it is neither, except in two cases. In a range of one row every row-fast step
is a wrap to the next column select of the same row, a cell on the same word line, and on a
macro of column mux 1 every column-fast step is a wrap to the adjacent row, a cell on the
same bit lines. A range of one position has no concurrent read.

A concurrent read compares like any read. A read of a position that the current pass has
not yet written compares against the current pass's background and logs what it finds,
for a concurrent read as for an operation read, so a program that is to pass on a good
macro writes every position in the pass before reading it. The two-port March C- does.

A concurrent read that miscompares gives a fail entry with ``concurrent`` = 1, the
position and logical address that were read, the element and operation index of the
write that carried it, and the stamp i + RL + 5 for the write's run cycle i. Its place in
the log follows the (stamp, macro index) order, as for any fail. The redundancy analyzer
takes it as a fail of the position read. At most one read reaches the read port and at
most one fail entry leaves the compare in each run cycle, because a write has no
operation read.

Power
~~~~~

A two-port macro is charged ``weight_concurrent`` in a run whose program has concurrent
reads (see Scheduler), for the whole of its test.

Online windows
~~~~~~~~~~~~~~

The window bus of a two-port macro keeps one address. A window read is issued on the
read port and a window write on the write port, never both in one cycle, so the window
runs as on a single-port macro with the same timing and offline bound.

ECC-protected macros
--------------------

An entry with a nonzero ``data_width`` D is an ECC entry. Its macro stores raw words of
W = ``width`` bits, D data bits in raw bits 0 to D - 1 and C check bits in raw bits D to
W - 1, of a single-error-correcting, double-error-detecting code. C is the smallest
count with 2^(C-1) - C >= D, so D = 8, 16, 32, 64, 128 and 135 take 5, 6, 7, 8, 9 and
9 check bits. D runs from 8 to 135 and W = D + C is at most 144. The generator refuses
an entry whose ``width`` is not D + C. Every rule of this specification holds for ECC
entries, two-port ones included, except those listed in Exceptions below.

Code
~~~~

The code is fixed by its check matrix of C rows and W columns. The column of data bit j
is the j-th C-bit vector of odd weight 3 or more, counted from 0 in order of increasing
weight and then increasing value. The column of check bit k (raw bit D + k) is the unit
vector with bit k set. The encoder sets check bit k to the XOR of the data bits whose
column has bit k set. The syndrome of a raw word is the XOR of the columns of its bits
that are 1, so an encoded word has syndrome 0. The decoder classifies a read by its
syndrome:

.. list-table::
   :header-rows: 1

   * - Syndrome
     - Class
     - Corrected data
   * - 0
     - none (0)
     - the data bits as read
   * - equal to the column of raw bit j
     - corrected (1)
     - the data bits as read with bit j inverted when j < D
   * - any other value
     - uncorrectable (2)
     - the data bits as read

Worked example, D = 8 and C = 5. Columns are written as syndrome bits 4 to 0.

.. list-table::
   :header-rows: 1

   * - Raw bit
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
   * - Column
     - 00111
     - 01011
     - 01101
     - 01110
     - 10011
     - 10101
     - 10110
     - 11001
     - 00001
     - 00010
     - 00100
     - 01000
     - 10000

Check bit 0 is the XOR of data bits 0, 1, 2, 4, 5 and 7, check bit 1 of 0, 1, 3, 4 and
6, check bit 2 of 0, 2, 3, 5 and 6, check bit 3 of 1, 2, 3 and 7, and check bit 4 of 4,
5, 6 and 7. Data 0xA5 encodes to the raw word 0x6A5. Read back unchanged it has
syndrome 00000 (class none). With raw bit 3 inverted (0x6AD) the syndrome is 01110,
the column of data bit 3, so the class is corrected and the corrected data is 0xA5. With
raw bits 0 and 1 inverted (0x6A6) the syndrome is 01100, which is no column, so the
class is uncorrectable and the data is 0xA6 as read.

Functional side
~~~~~~~~~~~~~~~

The collar of an ECC entry holds one encoder and one decoder, which the owner's accesses
and the test share. The owner writes D-bit words on ``func_wdata[D-1:0]``, and higher bits
are ignored. The encoder forms the raw word on ``mem_wdata``, and ``mem_mask`` has every
bit below W set, because ``func_mask`` is not used: every functional write of an ECC entry
writes a whole word. The decoder's data and syndrome are registered, and the class is
decoded from the registered syndrome. A functional read performed on
edge k returns its corrected data on ``func_rdata[D-1:0]`` (higher bits 0) after edge
k + RL, one cycle later than ``mem_rdata``, together with ``func_ecc_corrected`` (class
corrected) or ``func_ecc_uncorrectable`` (class uncorrectable), for one cycle. Both flags
are 0 in every other cycle and for every entry without ECC. ``func_rdata`` is undefined
outside that cycle. A read performed on the last edge before ``func_stall`` rises returns
its data and flags at this latency, although a run or a window may have begun by then.
Test reads and window reads never raise a flag.

The flags follow a read-valid pipeline on the controller's ``func_rst_n``. A read raises
its flags only when the synchronized ``func_rst_n[c]`` is released from the edge that
performs it to the cycle of its data. A read in flight when ``func_rst_n[c]`` is asserted,
or performed while it is asserted, returns undefined data and raises no flag. Because the
reset is asynchronous, a ``func_rst_n[c]`` asserted within the cycle of the data ends the
flag at once, so a pulse shorter than a cycle can be seen at the port. Such a read is not
an event and does not reach the error record. ``rst_n``
does not touch the owner's reads, whose data and flags arrive as usual while it is
asserted (see Functional error record for the events of that time).

On a two-port ECC entry the encoder sits on the write port and the decoder on the read
port. The collar compares the logical addresses of a functional read and a functional
write performed on the same edge. When they are equal, the read returns undefined data
and raises no flag, because what the macro returns is its own behaviour.

An online window reads and writes raw words and bypasses the code and the decode
register. The transparent test, its bound and the window length that Online transparent
test gives for the entry's own RL are therefore unchanged, and window reads never reach
the error record.

A run leaves test data in the macro, and in raw and injection modes that data need not
form code words. After a run the owner must write a word before it reads it, because a
read of a word that is not a code word raises a flag, which reaches the error record and,
in the safety build, the fault report.

Test modes
~~~~~~~~~~

``RUN_CFG.ECC`` chooses how a run tests ECC entries. Entries without ECC ignore it, and
the power-up run always uses raw mode.

.. list-table::
   :header-rows: 1

   * - ``ECC``
     - Mode
     - A write puts on the pins
     - A read is compared by
   * - 0
     - raw
     - the background over all W raw bits, codec bypassed
     - all W raw bits, as for any entry
   * - 1
     - through
     - the D-bit background through the encoder
     - its corrected data, syndrome and class
   * - 2
     - single injection
     - as through, then raw bit p inverted
     - class corrected and its corrected data
   * - 3
     - double injection
     - as through, then raw bits p and (p + 1) mod W inverted
     - class uncorrectable

p is the walking position of the pass (see Backgrounds), which is below W, so a run
with walking backgrounds and W passes places the injected error on every raw bit. Other
backgrounds run one pass with p = 0. In modes 1 to 3 the background is the pattern of
Backgrounds over data bits 0 to D - 1 only (data bit i is raw bit i and keeps its bit
line), so a walking background puts its walking bit on data bit p while p < D and has
no walking bit in a pass with p >= D. The expected data of a read is that background
XOR the read's polarity, which for a concurrent read is its own (see Two-port macros).
Raw mode is the production test and the mode for repair, since every data and check bit
is a cell that a spare may need to replace.

A read writes one log entry in these cases:

.. list-table::
   :header-rows: 1

   * - Mode
     - Entry when
     - Fail
   * - raw
     - a raw bit miscompares
     - always
   * - through
     - the syndrome is not 0, or the corrected data differ from the expected data
     - unless the class is corrected and the corrected data equal the expected data
   * - single injection
     - the class is not corrected, or the corrected data differ
     - always
   * - double injection
     - the class is not uncorrectable
     - always

A through-mode entry of class corrected whose corrected data match is an info entry.
It is logged with its syndrome and ``info`` = 1, but it is not a fail: it leaves the
macro's ``MACRO_FAIL`` bit clear and its controller's pass set, and it does not count as
a power-up fail. Every other entry is a fail. In modes 1 to 3 ``fail_bits`` holds the
data bits whose corrected value differs from the expected data (so 0 for an info entry,
and bits D and above are 0), and ``syndrome`` and ``class`` hold the read's, with syndrome
bits C and above 0. An entry of raw mode or of a macro without ECC has syndrome 0, class
none and ``info`` = 0, and its ``fail_bits`` are raw bits. At most one entry per read and
one read per run cycle still hold, so the fail buffers, credits, log, stop and resume are
as for any entry.

An entry does not record the mode of its run, so a fail of class none reads alike in raw
mode and in modes 1 to 3. Software takes the meaning of ``fail_bits`` from the ``ECC``
value that it wrote for the run, and a power-up run is always raw.

Exceptions
~~~~~~~~~~

Every exception that ECC entries make to the rest of this specification is listed here.

* The decode register is in the test path's read return in every mode, ahead of the
  collar's read return buffer, and counts as one more cycle of read latency in the whole
  test path, concurrent reads included. The buffer holds RL + 2 words. Stamps and the
  lane's finish are one run cycle later than on an entry without ECC (see Run timing),
  and the table generator counts that cycle in the entry's March C- time (see Power-up
  run).
* ``func_rdata`` is the decoder's corrected data, one cycle later than ``mem_rdata``,
  and ``func_mask`` and the bits of ``func_wdata`` from D up are not used (see Functional
  side).
* In modes 1 to 3 writes and reads take their data and compare from Test modes instead of
  Backgrounds, and ``fail_bits`` holds data bits after correction. Such an entry is not
  the bitmap form of Fail log, because a cell error that the code corrects does not show
  in it and check bits have no place in it.
* A read that does not fail can write an info entry (see Test modes). The entry takes its
  place in the log and the fail path like a fail entry, but ``ctrl_pass`` and
  ``MACRO_FAIL`` follow fail entries only.
* In a run with ``ECC`` 1 to 3 the analyzer of an ECC entry takes no fail, and the
  entry's result is not analysed: ``REPAIR_STATUS`` reads ``DONE`` = 1,
  ``NOT_ANALYSED`` = 1, ``REPAIRABLE`` = 0 and no new spare, and ``ROW_EN``, ``COL_EN``,
  ``REPAIR_ROWS`` and ``REPAIR_COLS`` show the spares in use at START. The result is
  ready when the lane finishes, so ``ctrl_done`` never waits for an analysis. The macro's
  bit of ``UNREPAIRABLE`` stays 0. Soft repair and fuse programming take no allocation
  from a macro whose result is not analysed, and leave its repair as it is.
  This holds for an entry without spares too.

A spare column of an ECC entry replaces one raw bit, data or check, with all its column
mux bit lines, and a spare row replaces the raw word as usual.

Functional error record
~~~~~~~~~~~~~~~~~~~~~~~

Each controller keeps a record of the functional reads of its ECC entries that raised a
flag (events):

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``CORRECTED``, ``UNCORRECTABLE``
     - events of each class since the last clear, 16 bits each, saturating at 0xFFFF
   * - ``VALID``
     - the record holds a first event
   * - ``CLASS``, ``MACRO``, ``ADDR``, ``SYNDROME``
     - the first event since the last clear: its class, macro index, logical address (on a
       two-port entry, that of the read port) and syndrome
   * - ``OVERFLOW``
     - an event was counted that the record did not take as its first event

Every event counts in its class. The record takes events in the order of their flags,
and those whose flags rise in one ``clk`` cycle together. When the record holds no first event, it takes one of them, an
uncorrectable event before a corrected one and then the lowest macro index, and every
other event of that cycle sets ``OVERFLOW``. When it already holds one, every event sets
``OVERFLOW``, and the first event is never replaced before a clear. Events reach the
record at most L + 4 ``clk`` cycles after their flags. An event whose flag has risen is
recorded whatever ``func_rst_n`` does afterwards.

A write of 1 to bit c of ``ECC_CLEAR`` clears controller c's counts, first event and
``OVERFLOW`` to 0 in the cycle in which the register block executes the write. Events
that reach the record in that cycle are recorded in
the cleared record (they are counted, and one of them becomes the first event), so a
clear loses no event. An event whose flag rises in that cycle or later is therefore kept,
and one whose flag rose L + 5 or more cycles earlier is cleared. An event in between can
be either, so a test that checks the record exactly keeps its events out of those
cycles.

The record is cleared by ``rst_n``. After ``rst_n`` it holds no event whose flag rose
before the synchronized ``rst_n`` ended, and takes every event whose flag rises after
that. ``func_rst_n`` does not touch it. ``ECC_CLEAR`` leaves ``safety_error`` and the
fault record as they are, and ``SAFETY_CLEAR`` leaves the error record as it is. The
record is read through ``ECC_SEL`` and the ``ECC_*`` registers in both builds.

In the safety build an uncorrectable event raises ``safety_error[c]`` with cause 3 (see
Fault report), at most L + 5 ``clk`` cycles after its flag, under the same rule for
``rst_n`` as the record.

Registers
---------

The register map is one 4 KB space of 32-bit registers at byte addresses. The production
build reaches it through the TAP, the safety build also through APB. Every access is a
whole register, and reserved bits read 0.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x474D4231
     - block identification
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - [7:0] number of macros, [11:8] number of controllers (``NUM_CTRLS``), [12] safety build, [23:16] ``LOG_DEPTH``, [27:24] ``LINK_STAGES``
   * - 0x008
     - ``VERSION``
     - RO
     - 0x00010001
     - [15:0] ``MINOR``, [31:16] ``MAJOR`` of the release, 1.1 in this version
   * - 0x010
     - ``RUN_CTRL``
     - WO
     - 0
     - [0] ``START``, [1] ``ABORT``, write 1 to act
   * - 0x014
     - ``RUN_CFG``
     - RW
     - 0
     - [1:0] ``ALGO``, [4:2] ``BG``, [12:5] ``WALK_PASSES``, [13] ``COL_FAST``, [14] ``EITHER_DOWN``, [16:15] ``ECC`` (see ECC-protected macros)
   * - 0x018
     - ``RUN_RANGE``
     - RW
     - 0x3FFF0000
     - [13:0] ``ROW_FIRST``, [29:16] ``ROW_LAST``
   * - 0x01C
     - ``BUDGET``
     - RW
     - ``BUDGET_RESET``
     - [15:0] power budget
   * - 0x020 to 0x02C
     - ``RUN_SEL0`` to ``RUN_SEL3``
     - RW
     - 0
     - macro m is selected by bit m mod 32 of ``RUN_SEL`` m / 32, bits of absent macros are ignored and read 0
   * - 0x030
     - ``RUN_STATUS``
     - RO
     - 0
     - [0] ``ACTIVE``, [1] ``STOPPED``, [2] ``ABORTED``, [15:8] ``CTRL_DONE``, [23:16] ``CTRL_PASS``, [31:24] ``CTRL_BUSY`` (a run is active and the controller is not done)
   * - 0x034
     - ``RUN_CYCLES``
     - RO
     - 0
     - run cycles of the current or last run
   * - 0x038
     - ``ERR``
     - RW1C
     - 0
     - [0] ``UNMAPPED``, [1] ``READ_ONLY``, [2] ``PROG_LOCKED``, [3] ``RUN_ACTIVE``, [4] ``LOG_EMPTY``, [5] ``BAD_VALUE``, [6] ``FUSE_BUSY``
   * - 0x040 to 0x04C
     - ``MACRO_DONE0`` to ``3``
     - RO
     - 0
     - macro finished in the current or last run
   * - 0x050 to 0x05C
     - ``MACRO_FAIL0`` to ``3``
     - RO
     - 0
     - macro logged a fail in the current or last run
   * - 0x060
     - ``PROG_SEL``
     - RW
     - 0
     - [3:0] ``INDEX`` (0 to 7 element, 8 element count), [6:4] ``CTRL`` (below ``NUM_CTRLS``)
   * - 0x064
     - ``PROG_DATA``
     - RW
     - store
     - the selected element word, or the element count (1 to 8) in [3:0]
   * - 0x070
     - ``LOG_SEL``
     - RW
     - 0
     - [2:0] ``CTRL`` (below ``NUM_CTRLS``)
   * - 0x074
     - ``LOG_STATUS``
     - RO
     - 0
     - [7:0] ``LEVEL`` of the selected log, [8] ``FULL``
   * - 0x078
     - ``LOG_POP``
     - WO
     - 0
     - a write removes the head of the selected log
   * - 0x080 to 0x09C
     - ``LOG_HEAD0`` to ``7``
     - RO
     - 0
     - head of the selected log, see below
   * - 0x0A0 to 0x0BC
     - ``CTRL_STATUS0`` to ``7``
     - RO
     - 0
     - controller c in ``CTRL_STATUS`` c: [0] ``BUSY``, [1] ``DONE``, [2] ``PASS``, [15:8] ``LOG_LEVEL``, unmapped for an absent controller
   * - 0x0C0
     - ``REPAIR_SEL``
     - RW
     - 0
     - [6:0] ``MACRO`` whose repair the next three registers show
   * - 0x0C4
     - ``REPAIR_STATUS``
     - RO
     - live
     - [0] ``DONE``, [1] ``REPAIRABLE``, [3:2] ``ROW_NEW``, [5:4] ``COL_NEW``, [7:6] ``ROW_EN``, [9:8] ``COL_EN``, [10] ``LOADED``, [11] ``NOT_ANALYSED``, [13:12] spare rows of the macro, [15:14] spare columns. ``ROW_NEW``, ``COL_NEW``, ``ROW_EN`` and ``COL_EN`` hold one bit per spare, bit k for spare k.
   * - 0x0C8
     - ``REPAIR_ROWS``
     - RO
     - 0
     - [13:0] row of spare row 0, [29:16] row of spare row 1
   * - 0x0CC
     - ``REPAIR_COLS``
     - RO
     - 0
     - [7:0] data bit of spare column 0, [23:16] data bit of spare column 1
   * - 0x0D0 to 0x0DC
     - ``UNREPAIRABLE0`` to ``3``
     - RO
     - 0
     - macro m has a done analyzer result that is not repairable and not ``NOT_ANALYSED``
   * - 0x0E0
     - ``FUSE_CMD``
     - WO
     - 0
     - [2:0] ``CMD``: 1 LOAD, 2 SOFT_REPAIR, 3 PROGRAM, 4 VERIFY
   * - 0x0E4
     - ``FUSE_STATUS``
     - RO
     - live
     - [0] ``BUSY``, [1] ``LOADED`` (every segment), [2] ``MARKER``, [3] ``PARITY_ERR``, [4] ``CONFLICT``, [5] ``VERIFY_ERR``
   * - 0x0E8
     - ``FUSE_COUNT``
     - RO
     - live
     - [7:0] ``PROGRAMMED``, [15:8] ``CONFLICTS``, [23:16] ``MISMATCHES``, [31:24] ``PARITY_ERRORS``
   * - 0x100
     - ``SAFETY_STATUS``
     - RO
     - 0
     - safety build: [7:0] ``SAFETY_ERROR``, [15:8] ``POWERUP_DONE``, [23:16] ``POWERUP_PASS``, [24] ``POWERUP_ACTIVE``
   * - 0x104
     - ``SAFETY_CLEAR``
     - WO
     - 0
     - safety build: [7:0] a 1 clears ``safety_error[c]`` and its fault record
   * - 0x108
     - ``FAULT_SEL``
     - RW
     - 0
     - safety build: [2:0] ``CTRL`` (below ``NUM_CTRLS``) whose fault record the next two registers show
   * - 0x10C
     - ``FAULT_INFO``
     - RO
     - 0
     - safety build: [0] ``VALID``, [2:1] ``CAUSE``, [10:4] ``MACRO``, [14:12] ``ELEM``
   * - 0x110
     - ``FAULT_WHERE``
     - RO
     - 0
     - safety build: [14:0] ``WHERE``
   * - 0x120
     - ``ONLINE_CTRL``
     - RW
     - 0
     - safety build: [7:0] ``ENABLE`` per controller, bits of absent controllers are ignored and read 0
   * - 0x124
     - ``ONLINE_WORDS``
     - RW
     - 16
     - safety build: [6:0] window words W, 1 to ``WINDOW_MAX`` (64)
   * - 0x128
     - ``ONLINE_INTERVAL``
     - RW
     - 4096
     - safety build: [23:0] ``clk`` cycles between windows
   * - 0x12C
     - ``ONLINE_TIMEOUT``
     - RW
     - 256
     - safety build: [15:0] ``clk`` cycles to wait for a grant
   * - 0x130 to 0x13C
     - ``ONLINE_MACRO0`` to ``3``
     - RW
     - 0
     - safety build: macro m takes part in online test, bits of absent macros read 0
   * - 0x140
     - ``ONLINE_SEL``
     - RW
     - 0
     - safety build: [2:0] ``CTRL`` (below ``NUM_CTRLS``) whose engine the next two registers show
   * - 0x144
     - ``ONLINE_COUNT``
     - RO
     - 0
     - safety build: [15:0] ``WINDOWS`` completed, [31:16] ``TIMEOUTS``, both wrapping
   * - 0x148
     - ``ONLINE_STATUS``
     - RO
     - 0
     - safety build: [0] ``REQ``, [1] ``OPEN``, [2] ``RESTORE`` (write-back after a reset until the release), [10:4] ``MACRO`` of the current or last window
   * - 0x180
     - ``ECC_SEL``
     - RW
     - 0
     - [2:0] ``CTRL`` (below ``NUM_CTRLS``) whose functional error record the next three registers show
   * - 0x184
     - ``ECC_CLEAR``
     - WO
     - 0
     - [7:0] a 1 clears controller c's functional error record, bits of absent controllers are ignored
   * - 0x188
     - ``ECC_COUNT``
     - RO
     - 0
     - [15:0] ``CORRECTED``, [31:16] ``UNCORRECTABLE``
   * - 0x18C
     - ``ECC_EVENT``
     - RO
     - 0
     - [0] ``VALID``, [1] ``OVERFLOW``, [3:2] ``CLASS``, [10:4] ``MACRO``, [24:16] ``SYNDROME`` of the first event
   * - 0x190
     - ``ECC_ADDR``
     - RO
     - 0
     - [13:0] ``ADDR`` of the first event

In the production build the safety build's addresses (0x100 to 0x14C) are unmapped. A
reset value of "store" reads the selected program word, March C- after reset. "live"
registers show state that ``rst_n`` does not reset (``LOADED`` and the macro's spare counts)
or that the load after reset sets at once (``FUSE_STATUS`` and ``FUSE_COUNT``).
``LOG_HEAD`` words read all zeros when the selected log is empty.

A table with fewer than eight controllers keeps the register layout of eight. The bits
of an absent controller (at or above ``NUM_CTRLS``) read 0 in ``RUN_STATUS``
(``CTRL_DONE``, ``CTRL_PASS`` and ``CTRL_BUSY``), the STATUS test data register,
``SAFETY_STATUS`` and ``ONLINE_CTRL``, and are ignored in writes of ``SAFETY_CLEAR`` and
``ONLINE_CTRL``. Its ``CTRL_STATUS`` register is unmapped, so an access to it fails with
``UNMAPPED`` and a read returns 0. A write of ``PROG_SEL``, ``LOG_SEL``, ``FAULT_SEL``,
``ONLINE_SEL`` or ``ECC_SEL`` whose ``CTRL`` field names an absent controller fails with ``BAD_VALUE``
and the register keeps its value (both fields of ``PROG_SEL``). These registers therefore
always select a built controller, and their reset value 0 is one.

.. list-table::
   :header-rows: 1

   * - Word
     - Fields
   * - ``LOG_HEAD0``
     - [0] ``VALID``, [7:1] ``macro``, [10:8] ``elem``, [13:11] ``op``, [16:14] ``bg``, [17] ``concurrent``, [19:18] ``class``, [20] ``info``, [31:24] ``walk``
   * - ``LOG_HEAD1``
     - [13:0] ``row``, [16:14] ``col``, [31:18] ``addr``
   * - ``LOG_HEAD2``
     - ``stamp``
   * - ``LOG_HEAD3`` to ``LOG_HEAD7``
     - ``fail_bits`` [31:0], [63:32], [95:64], [127:96], and [143:128] in [15:0] with ``syndrome`` in [24:16] of ``LOG_HEAD7``

The run settings (``RUN_CFG``, ``RUN_RANGE``, ``BUDGET``, ``RUN_SEL``) are captured at START.
Writing them during a run is allowed and affects the next run only. A controller's
program store is written through ``PROG_SEL`` and ``PROG_DATA`` and can be read back the
same way. Its reset contents are March C-.

An access that fails returns an error response (bridge status ERROR, or ``PSLVERR`` in
the safety build), sets its ``ERR`` bit and changes nothing else.

.. list-table::
   :header-rows: 1

   * - Case
     - ``ERR`` bit
   * - any access to an unmapped address
     - ``UNMAPPED``
   * - a write to a read-only register
     - ``READ_ONLY``
   * - a ``PROG_DATA`` write to controller c's store while controller c is busy (``CTRL_BUSY``)
     - ``PROG_LOCKED``
   * - ``START`` while a run is active
     - ``RUN_ACTIVE``
   * - ``LOG_POP`` of an empty log
     - ``LOG_EMPTY``
   * - ``START`` or a ``FUSE_CMD`` write while the fuse controller is busy
     - ``FUSE_BUSY``
   * - a ``FUSE_CMD`` write while a run is active, ``START`` while a power-up run is due
     - ``RUN_ACTIVE``
   * - a ``FUSE_CMD`` value other than 1 to 4, an ``ONLINE_WORDS`` value of 0 or above 64, an APB write with ``PSTRB`` other than 4'b1111
     - ``BAD_VALUE``
   * - a ``PROG_SEL``, ``LOG_SEL``, ``FAULT_SEL``, ``ONLINE_SEL`` or ``ECC_SEL`` write whose ``CTRL`` is ``NUM_CTRLS`` or above
     - ``BAD_VALUE``
   * - a ``RUN_CFG`` write with ``BG`` 6 or 7, a ``PROG_DATA`` element with ``op_count`` 0 or 7 in a non-pause element, an element count of 0 or over 8, ``START`` with ``ROW_FIRST`` above ``ROW_LAST``
     - ``BAD_VALUE``

A write of ``RUN_CTRL`` with both ``START`` and ``ABORT`` set acts as ``ABORT``. ``ABORT``
without an active run does nothing and is no error, and neither does a write with neither
bit set. A read of a write-only register
returns 0.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - a TAP and an APB access in the same cycle
     - the APB access is performed first and the TAP access in the next cycle, each with its own response
   * - START while a run is active
     - refused with ``RUN_ACTIVE``, the active run continues unchanged
   * - a program write while lanes of that controller run
     - refused with ``PROG_LOCKED``, the store is unchanged
   * - a pop of an empty log
     - refused with ``LOG_EMPTY``
   * - a pop while the merge writes a new entry in the same cycle
     - both happen, the level changes by 0
   * - a functional access to a macro in test mode
     - not performed, ``func_stall`` is high and the owner holds the request
   * - two lanes fail in the same run cycle
     - both are logged, in macro index order
   * - a power-up run due and a software START in the same cycle
     - the START is refused with ``RUN_ACTIVE`` and the power-up run starts
   * - a controller falls due while a software run is active
     - the power-up run starts after ``RUN_STATUS.ACTIVE`` has fallen, see Power-up run
   * - a ``RUN_CFG`` or ``PROG_DATA`` write and a START from the other port in the same cycle
     - the APB access is performed first. A write before the START is used by the run,
       charged weights included. After the START a ``RUN_CFG`` write affects the next run
       only and a ``PROG_DATA`` write is refused with ``PROG_LOCKED``
   * - a fuse command while a run is active, or START while the fuse controller is busy
     - refused with ``RUN_ACTIVE`` or ``FUSE_BUSY``
   * - ``SAFETY_CLEAR`` of controller c in the cycle of a new fault of c
     - the new fault stays recorded and ``safety_error[c]`` stays high
   * - an online window requested or open and a START
     - see Online transparent test
   * - a functional request in the cycle in which ``func_stall`` rises or falls
     - performed exactly when ``func_stall`` is low just before the edge, on both ports of a
       two-port macro alike, see Functional side and collar
   * - both functional ports of a two-port macro on one address in one cycle
     - passed to the macro unchanged, the result is the macro's own, and on an ECC entry
       the read raises no flag (see ECC-protected macros)
   * - a test write and a concurrent read in one cycle
     - never on one address, see Two-port macros
   * - a window read and a window write of a two-port macro
     - never in one cycle, see Two-port macros

Test access
-----------

The test access (``gmb_access``) joins the embedded TAP on ``tck`` to the register
block on ``clk``. It contains the TAP controller (``gmb_tap``), the test data registers,
one handshake bridge (``gmb_tck_bridge``) and the register block (``gmb_regs``). Every
register access, every log pop through the TAP and every status snapshot crosses the
same bridge, one transfer at a time.

.. list-table::
   :header-rows: 1

   * - Module
     - Clock
     - Contents
   * - ``gmb_tap``
     - ``tck``
     - the sixteen-state controller, the 4-bit instruction register, ``tdo`` and ``tdo_en``
   * - ``gmb_tdr_shift``
     - ``tck``
     - a capture and shift register, used for IDCODE, BYPASS and STATUS and inside the two TDRs below
   * - ``gmb_tdr_reg_access``
     - ``tck``
     - the REG_ACCESS TDR and the result of the last register access
   * - ``gmb_tdr_log``
     - ``tck``
     - the LOG TDR, the selected controller and the result of the last log transfer
   * - ``gmb_tck_bridge``
     - both
     - the four-phase handshake, the pending requests and the held response
   * - ``gmb_regs``
     - ``clk``
     - the register map, the error checks and the side effects, in three areas: run and
       program (``gmb_regs_run``), log and repair (``gmb_regs_log``), safety and online
       (``gmb_regs_safety``)

TAP
~~~

The TAP is an embedded TAP with no boundary register, so the chip-level TAP keeps
EXTEST and SAMPLE/PRELOAD. The controller implements all sixteen states of IEEE 1149.1. ``trst_n`` resets it
asynchronously to Test-Logic-Reset, and five ``tck`` cycles with ``tms`` high reach the
same state. Test-Logic-Reset selects IDCODE. The instruction register captures 0b0001.
TDRs capture on the rising edge of ``tck`` that leaves Capture-DR, shift on each rising
edge in Shift-DR and update on the rising edge that leaves Update-DR. ``tdo`` and
``tdo_en`` are registered on the falling edge of ``tck``, and ``tdo_en`` is 1 only in
Shift-IR and Shift-DR. TDR bits are shifted LSB first.

.. list-table::
   :header-rows: 1

   * - IR
     - Instruction
     - Length
   * - 0x1
     - ``IDCODE``
     - 32
   * - 0x2
     - ``REG_ACCESS``
     - 46
   * - 0x3
     - ``STATUS``
     - 32
   * - 0x4
     - ``LOG``
     - 247
   * - 0xF and every other code
     - ``BYPASS``
     - 1, captures 0

Test data registers
~~~~~~~~~~~~~~~~~~~

REG_ACCESS
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Shifted in
     - Captured
   * - 31:0
     - write data
     - read data of the last completed access, 0 after a write, an error or an abort
   * - 33:32
     - byte address [1:0]
     - access status
   * - 43:34
     - byte address [11:2]
     - 0
   * - 44
     - write
     - 0
   * - 45
     - ``GO``
     - 0

Update-DR with ``GO`` = 1 queues one register access when the same scan captured a
status other than BUSY and the status is still not BUSY at Update-DR. Otherwise the
access is not performed. A scan that captured BUSY changes nothing, and one that meets
``rst_n`` ends as Resets of the access path gives. Update-DR with ``GO``
= 0 does nothing, so a scan with ``GO`` = 0 is the polling scan.

STATUS
^^^^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Captured
   * - 7:0
     - ``CTRL_DONE``
   * - 15:8
     - ``CTRL_PASS``
   * - 23:16
     - ``CTRL_BUSY``
   * - 24
     - ``ACTIVE``
   * - 25
     - ``STOPPED``
   * - 26
     - ``ABORTED``
   * - 29:28
     - access status, as in REG_ACCESS
   * - 31
     - snapshot valid

Bits 27 and 30 read 0. The snapshot is the one taken by the last completed bridge
transfer. Snapshot valid is 0 after ``trst_n``, while the system side is in reset and
until a transfer completes after it. Update-DR of STATUS has no effect.

LOG
^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Shifted in
     - Captured
   * - 1:0
     - [1:0] controller
     - log status
   * - 2
     - [2] controller
     - ``VALID``
   * - 3
     - ``POP``
     - ``gmb_log_t`` bit 0
   * - 246:4
     - ignored
     - ``gmb_log_t`` bits 243:1

The entry is the packed ``gmb_log_t`` of ``gmb_pkg``, ``fail_bits`` in its lowest bits,
then ``walk``, ``bg``, ``op``, ``elem``, ``col``, ``row``, ``addr``, ``stamp``,
``concurrent``, ``syndrome``, ``class``, ``info`` and ``macro`` in its highest. ``VALID`` is 1 when the log status is not BUSY, the held
head belongs to the selected controller and the log was not empty when the head was
fetched. The entry reads all zeros when ``VALID`` is 0.

Update-DR selects the shifted controller. It pops when ``POP`` is 1, the same scan
captured ``VALID`` = 1 and the shifted controller is the selected one. A scan that pops
or changes the controller queues one log transfer, and the log status is BUSY until it
has completed. Any other LOG scan starts no transfer. The selected controller is 0
after ``trst_n`` and Test-Logic-Reset. An absent controller (at or above ``NUM_CTRLS``)
can be shifted in. Its log reads as empty, so ``VALID`` is 0 and no scan pops it.

Bridge
~~~~~~

The bridge is a four-phase handshake. The ``tck`` side raises a request level with the
request data, the ``clk`` side performs the transfer, holds its response and raises the
acknowledge level, the ``tck`` side takes the response and drops the request, and the
``clk`` side drops the acknowledge. Both levels cross through ``gmb_sync`` with two
stages. The request data (transfer kind, write, address, write data, controller) is
held from the rising request until the acknowledge has been seen, and the response
(status, read data, snapshot, head and its controller) is held from the rising
acknowledge until the next request is taken. Both buses must reach their destination
flops within one period of the faster clock (a maximum delay constraint, not a false
path).

The ``clk`` side registers the request in the cycle in which it sees the request level
and decides from that copy in the next cycle whether to perform it. The ``tck`` side
copies the held response in the ``tck`` cycle in which it sees the acknowledge and
decodes the status, read data, snapshot and head from that copy one ``tck`` cycle later.
The status reads BUSY until then.

Transfers
^^^^^^^^^

When the ``tck`` side is free it starts the first of:

#. a queued register access, which the ``clk`` side passes to ``gmb_regs``;
#. a queued log transfer, which pops the head of its controller through ``gmb_regs``
   when it carries a pop, and otherwise only reads the head;
#. a refresh, which reads the status snapshot and the head of the selected log.

Every transfer returns the snapshot and the head of its controller. The ``clk`` side
samples both three ``clk`` cycles after the register response, so the head after a pop
is the new one. The refresh runs whenever nothing is queued, as long as ``tck`` runs. A
register access that is queued behind a refresh waits for that refresh to complete.

Status
^^^^^^

The access status (REG_ACCESS and STATUS) and the log status (LOG) use the codes of
``gmb_acc_status_e``.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Reported when
   * - 0
     - READY
     - the last access or log transfer completed with an OK response, or none has been made since ``trst_n``
   * - 1
     - BUSY
     - an access (or log transfer) is queued or in flight, or the bridge has not completed a transfer since the last ``rst_n`` or ``trst_n``
   * - 2
     - ERROR
     - the last one completed with an error response
   * - 3
     - ABORTED
     - the last one was cut by ``rst_n`` and was not performed after it

Polling
^^^^^^^

A register access is made as follows:

#. Shift REG_ACCESS with ``GO`` = 1, the write bit, the address and the write data.
#. Shift REG_ACCESS with ``GO`` = 0 until the captured status is not BUSY.
#. The last capture holds the status and, for a read with status READY, the read data.

A status of BUSY in the capture of step 1 means the access was dropped, and step 1
must be repeated once a polling scan reads a status other than BUSY. No fixed number of
polling scans is specified, because it depends on the ratio of ``tck`` to ``clk`` and on
a refresh that may be in flight.

The log is read by shifting LOG with the controller and ``POP`` = 0 once to select it,
then with ``POP`` = 1 repeatedly. Each scan that captures status READY and ``VALID`` = 1
delivers one entry and removes it. Scans that capture BUSY deliver nothing and remove
nothing. The log is empty when a scan captures READY and ``VALID`` = 0.

Register block
~~~~~~~~~~~~~~

``gmb_regs`` takes requests on a generic port of ``HOSTS`` requesters. Each requester
presents valid, write, address, write data and a log pop with its controller, and holds
them until ready. When several are valid in one cycle, the lowest index is taken first.
The production build has one requester (the bridge). The safety build places the APB
port at index 0 and the bridge at index 1, which gives the order of "Requests that
meet".

An accepted access is executed in the next cycle and its response (error and read
data) is returned in the cycle after that. Each area of the block registers its own read
word at the end of the execute cycle, 0 unless it holds the register read, and the
response read data is the OR of the three words. One access is accepted per cycle. After an
access that starts or aborts a run, writes the program store or pops a log, no access
is accepted in the two cycles after its acceptance, so the next access sees the store, the log head and the
run state that the effect left.

``REPAIR_STATUS``, ``REPAIR_ROWS`` and ``REPAIR_COLS`` are registered in the register
block, so they show the selected macro as it was one cycle before the access is
executed. An access right after a ``REPAIR_SEL`` write already shows the new macro.

A START takes effect in the cycle of its response, two cycles after the register block
accepts the access, and the scheduler raises ``RUN_STATUS.ACTIVE`` in the cycle after
that. Where other sections count cycles from the cycle in which a START is accepted, they
count from the cycle of its response. For four cycles after a START pulse the register
block treats the run as active, so a second START is refused with ``RUN_ACTIVE`` and a
``PROG_DATA`` write with ``PROG_LOCKED``. ``ABORT`` is passed to the
scheduler only while the run is active in this sense.

A failed access sets exactly one ``ERR`` bit, checked in this order: ``UNMAPPED``,
``READ_ONLY``, a partial APB write (``BAD_VALUE``), ``RUN_ACTIVE`` or ``PROG_LOCKED``,
``FUSE_BUSY``, ``BAD_VALUE``, ``LOG_EMPTY``. Its read data
is 0. A log pop of the LOG TDR that finds the log empty sets ``LOG_EMPTY``, like a
``LOG_POP`` write.

The following rules complete the register map.

* An address that is not a multiple of 4 is unmapped.
* ``RUN_SEL`` bits of macros at or above ``NUM_MACROS`` read 0 and ignore writes.
* While ``PROG_SEL.INDEX`` is 9 to 15, ``PROG_DATA`` reads 0 and a write is refused with
  ``BAD_VALUE``. A write of the element count stores [3:0] only.
* ``LOG_STATUS.FULL`` is 1 when the level equals ``LOG_DEPTH``.

Resets of the access path
~~~~~~~~~~~~~~~~~~~~~~~~~

The ``tck`` side of the bridge and the TDRs are reset by ``trst_n``. The ``clk`` side and
the register block are reset by the synchronized ``rst_n``. The ``tck`` side also sees
``rst_n`` through a reset synchronizer (asynchronous assertion) and one more flop, so it
reports BUSY from the first rising edge of ``tck`` after ``rst_n`` is asserted, even when
``tck`` was stopped over the assertion. A capture on that edge still shows the status from
before. The ``tck`` side goes on reporting BUSY after the reset until the bridge has
completed a transfer, which is when the STATUS snapshot becomes valid again.

.. list-table::
   :header-rows: 1

   * - Event
     - Access path
   * - ``rst_n`` with an access or log transfer queued or in flight
     - BUSY until the bridge has completed a transfer after the reset, then ABORTED. The access is not performed after the reset. The next access completes normally.
   * - ``GO`` shifted while the system side is in reset or before the bridge has completed a transfer after it
     - BUSY at Update-DR, so the access is dropped. When the same scan captured BUSY, the status is unchanged. When it captured another status (``rst_n`` asserted during the scan), the access ends ABORTED with read data 0.
   * - ``trst_n``
     - the TDRs and their results return to reset (status READY). A transfer already taken by the system side completes there, one not yet taken never starts, and its response is dropped. The ``tck`` side first waits for the acknowledge to be low, then completes one empty transfer that carries the previous request data unchanged, then resumes. The status reads BUSY until that transfer has completed.
   * - Test-Logic-Reset by ``tms``
     - the TDRs and their results return to reset. The bridge is not reset, so a queued or in-flight transfer completes in the system domain and its response is dropped. The status reads BUSY until it has completed.

An access or log transfer cut by ``rst_n`` ends ABORTED, whether it was queued or in
flight. A queued one is dropped on the ``tck`` side. One in flight keeps its request high
across the reset. After its own reset the ``clk`` side waits two cycles for the request
synchronizer to fill, then acknowledges a request that is already high with ABORTED and
does not perform it. Of the held response only an abort flag is reset, which then
reads ABORTED, and its data keep their value. An ``rst_n`` edge at the ``tck`` edge that
copies the response therefore gives either the response or ABORTED, never a mixture.
An access that the ``clk`` side acknowledged just before the reset, and whose acknowledge
the ``tck`` side sees only during the reset, also ends ABORTED. An access that the ``clk`` side took shortly before
the reset may have reached the register block. ABORTED therefore means that at most the
effects kept by ``rst_n`` remain (see Resets), and software repeats the access.

The first transfer to complete after the reset is the one the reset cut or a refresh that
the ``tck`` side starts when it sees the reset end. Because the TDRs report BUSY until it
has completed, a register access or log transfer never reaches the ``clk`` side while that
side still waits for its synchronizer. Only the refresh, or the empty transfer after
``trst_n``, can therefore be acknowledged ABORTED without having been cut, and neither
carries an access.

After ``trst_n`` the request data register keeps its value and only the transfer kind is
reset, to an empty transfer. The kinds are encoded so that an empty transfer differs from
a register access or a pop in one bit, and the ``clk`` side samples that bit into one
register of its request copy, from which alone it decides. A request cut by ``trst_n``
that the ``clk`` side still takes is therefore performed as it was shifted or not at all. The request data
register is cleared instead while the system side is in reset and no request is high.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - What it alone does
   * - ``rst_n``
     - aborts every run, clears logs, results, analyzer results and registers, and takes every collar out of test mode. Repair outputs, loaded flags, power-up due flags and holds are kept, and an open online window is restored and released. A bridge transfer queued or in flight ends ABORTED, never with a hang.
   * - ``func_rst_n[c]``
     - resets the functional side of controller c's wrappers and marks their repair not loaded, so their stalls rise until the repair is loaded again. In the safety build it sets the power-up due flag of controller c and the hold of its ``powerup`` macros. An open online window of controller c is restored and released (see Online transparent test).
   * - ``rst_n`` and ``func_rst_n[c]`` together
     - also reset controller c's online engine and drop its open window
   * - ``trst_n``, Test-Logic-Reset
     - resets the TAP and its TDRs. Runs, logs and results are untouched. A transfer cut by it either completes in the system domain or never starts, and its response is lost.

No port accepts a transfer while the logic behind it is in reset. The TAP side reports
BUSY while the system side is in reset and until the bridge has completed a transfer
after it, and APB holds ``PREADY`` low until its reset has ended.

The bridge is a four-phase request and acknowledge handshake. Each side waits after its
own reset for the other's level to return low. A system side that leaves reset and finds
a request already high acknowledges it with ABORTED and does not perform it.

Hub to wrapper link
-------------------

The link is internal to the shipped tops. Its words are ``gmb_link_down_t`` and
``gmb_link_up_t`` of ``gmb_pkg``, delayed by ``LINK_STAGES`` flops in each direction.
Every wrapper registers the whole down word once more at its input, and its units read
their own copies of the run clock enable, clear and abort from that stage. A down word
therefore reaches the wrapper's logic L + 1 ``clk`` cycles after the hub sends it, an up
word reaches the hub L cycles after the wrapper sends it, and the round trip is 2L + 1
cycles. Every field of the down word takes the same delay, so the run clock enable, the
start, the program load and the fail credits keep their relative timing.

Every figure of this specification that is derived from L counts that stage where it
crosses the link downward. A lane's fail FIFO keeps 2L + 2 entries free once it reports
low, one for each cycle in which a push can still happen before the stopped run clock
enable reaches it. The window bus of the safety build (``gmb_win_down_t`` and
``gmb_win_up_t``) has no such stage and keeps L in each direction.

Fail credits
~~~~~~~~~~~~

A wrapper sends a fail entry to its controller only against a credit, and every credit
stands for one slot at the controller, so no entry is ever refused. The controller
returns the credit (``fail_credit``, one per ``clk`` cycle) when the merge pops the
entry into the log. A credit spent in ``clk`` cycle t can be spent again in cycle
t + R at the earliest, where R = 2L + 6 is the credit round trip of
``gmb_pkg::fail_round_trip``, the wrapper's down stage included.

.. list-table::
   :header-rows: 1

   * - Credits
     - Count
     - Slots at the controller
   * - own credits of each lane (``FAIL_CREDITS``)
     - 2
     - the lane's head and next slots, whose keys the merge compares
   * - pool of each controller (``fail_pool_credits``)
     - R - 2, that is 4, 6, 8 and 10 at L = 0 to 3
     - a FIFO of the pool holder's later entries

A lane's own two credits are never lent. The pool is held by at most one lane of a
controller at a time, and a lane that holds it has R credits, enough for one entry in
every ``clk`` cycle.

A busy lane without the pool raises ``pool_want`` once it has spent an own credit while
its fail FIFO still holds an entry. The level stays high until the pool is granted to it
or its lane finishes, and START and ABORT clear it. When no lane holds the pool, the
controller grants it (``pool_grant``, which adds R - 2 to the wrapper's count) to the
lowest lane whose ``pool_want`` it sees, or to the lowest lane whose ``lane_busy`` it
sees when no lane wants it. While another lane wants the pool the controller holds
``pool_wait`` high to the holder. The holder gives the pool back (``pool_release``) once
its fail FIFO is empty and all R credits are back, and either its lane has finished or
it sees ``pool_wait``. Every grant and every release is a single pulse, and a lane that
holds the pool never raises ``pool_want``.

A holder that keeps failing keeps the pool, so a second failing lane of the controller
runs on its own credits and can stop the run clock. When only one lane of a controller
fails and the pool sits on an idle lane, the pool is handed over at the failing lane's
first fails. The failing lane can spend its pool credits 4L + 7 ``clk`` cycles after its
``pool_want`` rises, which is a few cycles after its first fail when it fails on every
read: ``pool_want`` goes up, ``pool_wait`` comes down, the release goes up and the grant
comes down, each with its register. The run clock can stop in that time, and until the
fail FIFO of 2L + 4 entries has drained, so such a run loses at most 6L + 13 ``clk``
cycles against the same run without fails, and none after the hand-over. The release can
be delayed further while the holder fails itself.

The own credits keep the merge from a deadlock. Without them a lane that fails on every
read would hold every credit of the controller, another lane's single fail would wait
for a credit, that lane's mark would hold the merge, nothing would be popped and no
credit would return, while the log was not full.

At START (``run_clear``) every wrapper sets its count to its own two credits and drops
the pool, and the controller takes the pool back. Credits and grants that meet the
clear of START or of ABORT are dropped, and a release is taken only from the lane that
holds the pool. ``rst_n`` clears both sides.

.. list-table::
   :header-rows: 1

   * - Word
     - Field
     - Meaning
   * - ``gmb_link_down_t``
     - ``fail_credit``
     - one credit returned
   * - ``gmb_link_down_t``
     - ``pool_grant``
     - the controller's pool granted to this lane
   * - ``gmb_link_down_t``
     - ``pool_wait``
     - another lane of the controller wants the pool that this lane holds
   * - ``gmb_link_up_t``
     - ``pool_release``
     - the pool given back, with all of its credits
   * - ``gmb_link_up_t``
     - ``lane_busy``
     - the lane has started and not finished, so it can take the pool
   * - ``gmb_link_up_t``
     - ``pool_want``
     - the lane has spent an own credit with an entry still waiting and asks for the pool

Redundancy analysis
-------------------

Every wrapper whose macro has a spare row or a spare column holds an analyzer. It
takes the fails of its own lane in the run, in the order the lane produces them, and
decides whether the macro's free spares can cover them.

A fail at physical row r with ``fail_bits`` bit i set is the failing cell (r, i). A
spare row covers every cell of one physical row (at every column select), and a spare
column covers every cell of one data bit (all its bit lines). At START the analyzer
takes the spares in use, fused or soft repair, from the macro's repair (see Repair chain
and fuses). Only the other spares are free. A failing cell in a row replaced by a
spare row in use can be covered only by a free spare column, and one in a data bit
replaced by a spare column in use only by a free spare row.

The macro is repairable exactly when some assignment of its free spares covers every
failing cell of the run. The analyzer then allocates as few spares as cover them.
When several allocations of that size exist, which one is chosen is not specified, so
the tests check the verdict, the coverage and the number of new spares rather than the
rows and data bits chosen. A new spare takes a slot that was free at START. An
unrepairable macro gets no new spare. A macro without spares is repairable exactly
when its lane logged no fail.

The analyzer sorts out must-repair rows and columns while the run goes on (a row with
more failing data bits than free spare columns takes a spare row, and a data bit failing
in more rows than there are free spare rows takes a spare column) and keeps the other
failing rows in a small content-addressed table. When the lane has finished it
searches every assignment of the remaining free spares in a few pipelined cycles. It
accepts one fail per run cycle, so the lane never waits for it, and it never drops a
fail. Where one failing cell makes its row and its data bit must-repair at the same time,
the order in which the two are taken is not specified. The verdict does not depend on it,
because every repair of the macro must then take both, whichever is taken first.

An accepted fail is first reduced to its row, up to two failing data bits outside the
spare columns in use, a more-than-two flag and whether it lies in a spare in use. That
form is registered, so a fail enters the queue one ``clk`` cycle after it leaves the
lane's compare. Accepted fails wait in a queue of 1 + ``spare_rows`` + ``spare_cols``
entries. The analysis takes one fail from it in every ``clk`` cycle except a cycle in which it
allocates a must-repair spare and keeps the fail for the next cycle. A run has at most
``spare_rows`` + ``spare_cols`` such cycles, and one fail at most arrives per cycle, so
the queue never holds more than one fail beyond them, even when every read fails.

The queue is a ring of slots written under a write pointer, with its head held in a
register of its own. A pop moves the read pointer and loads the head register from the
slot behind the head, so the loop's decision reaches that register and a few pointer and
count bits, and no slot. A head read through the read pointer was not chosen, because the
pointer would then drive every bit of the head ahead of the loop's compares, which costs
more than the head register's one select after the decision. The loop keeps the
summaries of its table in registers updated with each table write: which entries are
live, which hold two data bits, how many entries hold each data bit, and the free spares
themselves. Its must-repair rows and data bits, and the entries of rows in a spare row in
use that the free columns can no longer cover, are also registers, formed from the
table's next state in the cycle of the write. It also keeps the head's row and data bits
matched against the table and the new spares. These matches are formed for the next head
in the cycle before and corrected for that cycle's writes. The decision for a head
therefore starts from registers, and the loop still takes one head per ``clk`` cycle.

Once the lane has finished, the search starts in the ``clk`` cycle after the queue has
emptied and takes two cycles. When the last fail of a run leaves the lane's compare in
``clk`` cycle t, the verdict is ready in cycle t + 5 + Q. Q counts the cycles in which
the loop keeps its head for an allocation, from the last cycle in which the queue was
empty before t until it is empty again, so Q is at most ``spare_rows`` + ``spare_cols``.
Q is not the number of must-repair spares. An allocation that also places its head keeps
no cycle, and a fail that finds room in the table is inserted, must-repair or not, and
gets its spares from the search at no extra cycle. The verdict reaches the scheduler in
cycle t + 5 + Q + L, so ``ctrl_done`` rises in cycle t + 6 + Q + L at the earliest. It
rises later when the weight return or the log of the run ends later (see Run results).

The result of a macro is cleared by a START that selects it, by ABORT (for every macro)
and by ``rst_n``, and stays until then. It is read through ``REPAIR_SEL`` and the
``REPAIR_*`` registers (through ``REG_ACCESS`` from the TAP), where ``ROW_EN``,
``COL_EN``, ``REPAIR_ROWS`` and ``REPAIR_COLS`` show the result's allocation. The
allocation becomes the macro's repair only through a soft repair (see Repair chain and
fuses). ``REPAIR_STATUS.DONE`` rises once the lane has finished and the verdict is
ready, and ``ctrl_done[c]`` waits for the verdict of every selected macro of controller
c. The March C- target of Targets holds for a macro with two spare rows and two spare
columns with a fail on its last read.

Repair chain and fuses
----------------------

The repair of a macro with spares, its spare rows and columns in use, is held in the
update stage of its repair segment. The repair outputs (``mem_spare_*``) show the update
stage, except while an online window holds the macro, when they keep their value until
the window's release (see Online transparent test). Everything else that uses the repair
reads the update stage, in a window too: the analyzer at START, soft repair and the
wanted image of program and verify.

The segments of all wrappers with spares form one serial chain in macro index order,
each with a shift stage in front of its update stage, so neither the repair nor the
outputs change while the chain shifts. The fuse controller in the hub loads the chain
from the eFuse block, applies soft repair, programs fuses and verifies them. Macros
without spares have no segment and their repair outputs stay 0.

Each segment has a loaded flag (``REPAIR_STATUS.LOADED``). ``func_rst_n[c]`` clears the
update stages and loaded flags of controller c's segments and nothing else of the
chain, and a macro with spares keeps ``func_stall`` high while its flag is clear. Shift
stages are reset by ``rst_n`` only. A macro without spares always counts as loaded.

.. list-table::
   :header-rows: 1

   * - Operation
     - Started by
     - Effect
   * - load
     - ``rst_n`` or any ``func_rst_n[c]`` ending while a segment is not loaded, and
       ``FUSE_CMD`` = LOAD
     - reads the image, shifts it into the chain and updates every segment that is not
       loaded (every segment for the command), then marks them loaded
   * - soft repair
     - ``FUSE_CMD`` = SOFT_REPAIR
     - every macro whose analyzer result is done and repairable gets its allocation (the
       spares in use and the new ones) as its repair, the others keep theirs
   * - program
     - ``FUSE_CMD`` = PROGRAM
     - programs the wanted image into blank records, as below
   * - verify
     - ``FUSE_CMD`` = VERIFY
     - reads the marker and every record back and compares them with the wanted image

The wanted image is the repair that a soft repair would leave: for every spare, its
value in the update stage, or the analyzer's new allocation where the analyzer result
is done and repairable. A load after ``rst_n`` alone finds every segment loaded and
reads nothing, so a reset of the test logic never changes a repair under a running
owner. A segment whose ``func_rst_n`` is still asserted cannot be loaded and is left for
the load that the end of that reset starts. After each load the fuse controller loads
again while a segment of a controller out of functional reset is not loaded, so a
``func_rst_n[c]`` held through a load or pulsed in the middle of a shift is followed by
a reload of controller c's segments once it ends. No other controller's repair
changes, and a controller held in functional reset does not keep the fuse controller
busy.

The hub passes each segment's serial output on to the next segment, so the chain
shifts one bit every 2 x ``LINK_STAGES`` + 3 ``clk`` cycles, the round trip of the link.
A segment holds 15 bits per spare row and 9 per spare column (3,039 bits for the full
table). A load that does not find the marker shifts nothing when no shift has happened
since ``rst_n`` or since the last such load, because every shift stage then holds 0
already. ``FUSE_STATUS.BUSY`` is high while an operation runs and while a command or a
load waits to start, and a command that arrives while a load is due runs after it. A
soft repair leaves out every controller that is in functional reset or not loaded at
its start, or whose ``func_rst_n`` is asserted before the update. Their segments are
reloaded from the fuses instead.

Load, soft repair and ``func_rst_n[c]`` change the repair at once. Software issues
``SOFT_REPAIR`` and ``LOAD`` only while the owners of the affected macros are idle,
because the contents an owner sees in a repaired row or column change with the repair. A
``func_rst_n[c]`` during a run that tests controller c's macros clears their repair until
it is reloaded, so reads of repaired rows or columns in that time can fail.

The image is ``FUSE_WORDS`` (256) words of 32 bits. Word 0 holds the marker
``FUSE_MARKER`` (0x474D4655). Word 1 + k holds the record of the k-th spare in chain
order: the macros with spares in macro index order, each with its spare rows 0 and 1
and then its spare columns 0 and 1, as far as it has them. The number of records plus
one must not exceed ``FUSE_WORDS``, which elaboration checks.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ENABLE``
     - the spare is in use
   * - 14:1
     - ``ADDR``
     - physical row of a spare row, or data bit of a spare column in bits 8:1
   * - 30:15
     - reserved
     - 0
   * - 31
     - ``PARITY``
     - XOR of bits 30:0

A blank record (all zeros) is an unused spare. A load that does not find the marker
takes every record as blank and clears ``FUSE_STATUS.MARKER``. A record whose parity
does not match, or whose reserved bits are not 0, is taken as blank, counted in
``FUSE_COUNT.PARITY_ERRORS`` and sets ``FUSE_STATUS.PARITY_ERR``.

A program first programs the marker if word 0 is blank. It then compares every
record with the wanted one. A blank record that should be in use is programmed, one
bit at a time for every 1 in the wanted record, and counted in ``PROGRAMMED``. A record
equal to the wanted one is left alone. Any other record would need a fused bit
cleared: it is not programmed, and it is counted in ``CONFLICTS`` and sets
``CONFLICT``. A marker word that is neither blank nor ``FUSE_MARKER`` is a conflict and
ends the program with nothing else written. Because only blank records are written, a
second test insertion adds its new spares to the first insertion's.

A verify reads every word of the image that the marker and records occupy and counts
each word that differs from the wanted image in ``MISMATCHES``. ``VERIFY_ERR`` is set
when the count is not 0.

Each operation clears its own status fields when it starts: a load ``MARKER``,
``PARITY_ERR`` and ``PARITY_ERRORS``, a program ``CONFLICT``, ``PROGRAMMED`` and
``CONFLICTS``, a verify ``VERIFY_ERR`` and ``MISMATCHES``. ``rst_n`` clears them all. A
foreign marker counts as one conflict, and a load that does not find the marker counts
no parity error. A disabled spare's wanted record is blank.

eFuse port
----------

The eFuse block is word addressed. A read holds ``fuse_rd_req`` high with
``fuse_rd_addr`` stable until ``fuse_rd_ack`` is high for one cycle, in which
``fuse_rd_data`` is valid. A program holds ``fuse_pgm_req`` high with ``fuse_pgm_addr``
and ``fuse_pgm_bit`` stable until ``fuse_pgm_ack`` is high for one cycle, after which
that bit reads 1 unless the fuse is faulty. Each request falls in the cycle after its
acknowledge at the earliest. The acknowledge may come any number of cycles after the
request rises, one or more, and the controller waits for it. Only one request is high
at a time.

Power-up run (safety build)
---------------------------

Each controller has a power-up due flag. It is set while ``func_rst_n[c]`` is asserted,
and cleared when a power-up run that includes controller c ends, finished or aborted.
``rst_n`` does not change it. Whenever no run is active, the fuse controller is idle,
and a controller with at least one macro flagged ``powerup`` is due, out of functional
reset and has every segment loaded, the block starts a power-up run. It selects every
``powerup`` macro of every such controller and runs March C- with a solid background,
row-fast up order for the either elements, the full range, raw mode on ECC entries and
the budget ``BUDGET_RESET``. The run settings of the registers are not used. The loaded flags
reach the hub over the links, so a controller joins a run no earlier than 2 x
``LINK_STAGES`` + 4 ``clk`` cycles after its synchronized ``func_rst_n[c]`` has ended.
A controller still held in functional reset stays due and is tested by a later
power-up run. A controller that falls due while a software run is active waits until
``RUN_STATUS.ACTIVE`` has fallen, so a power-up run never shares the budget with a
software run, whose two-port macros may be charged ``weight_concurrent``. A software
START is refused with ``RUN_ACTIVE`` while a power-up run is waiting to start, that is
while a controller with ``powerup`` macros is due and out of functional reset.

The power-up run starts macros strictly in start-rank order. In every run cycle the
first pending macro in (``rank``, macro index) order starts if its effective weight fits
the free budget, and no macro starts when it does not. Software runs keep the
first-fit rule of Scheduler. The table generator computes the ranks of a table by
simulating this rule over the macros' March C- times with the budget ``BUDGET_RESET``
and refuses a table whose power-up run would exceed 1.10 times the lower bound, the
larger of the longest single macro test and the sum of test time times weight divided
by the budget. The macro list gives that budget (key ``budget``, 0xFFFF when it is
absent), and the generated package holds it as ``BUDGET_RESET`` for the testbench.

A ``powerup`` macro of controller c keeps ``func_stall`` high from the assertion of
``func_rst_n[c]`` until its own test in the power-up run has returned its weight,
including the time it waits for the run and for the scheduler. ``func_stall[m]`` falls
L + 3 ``clk`` cycles (L for ``LINK_STAGES``) after the macro's weight returns, so L + 2
cycles after ``ctrl_done[c]`` rises when it is the last macro of controller c to return.
ABORT of a power-up run releases every macro it held. A ``func_rst_n[c]`` asserted during a power-up run
that includes controller c holds its macros again and keeps the controller due after
the run, and the run releases none of them after it. ``rst_n`` during a power-up run
ends it without clearing any due flag or hold, so the run starts again after the
reset. A wrapper ignores a power-up release that reaches it within ``LINK_STAGES`` + 4
``clk`` cycles after its synchronized ``func_rst_n[c]`` ends, so a release that was
already on the link when ``func_rst_n[c]`` was asserted cannot open a macro that the
reset has held again. A software run started while ``func_rst_n[c]`` is held tests
controller c's selected macros like any other run, because the functional reset acts
on the functional side only. The production build has no power-up run and no hold: it loads the repairs
after reset and waits.

``ctrl_done`` and ``ctrl_pass`` behave as for any run, and the log holds every fail of
the run. ``SAFETY_STATUS`` gives ``POWERUP_ACTIVE`` and, per controller, ``POWERUP_DONE``
and ``POWERUP_PASS`` of the last power-up run that included it. They are cleared by
``rst_n`` and for the controllers of a power-up run when it starts.

Fault report (safety build)
---------------------------

``safety_error[c]`` rises in the cycle after the first log entry of controller c in a
power-up run is written, after a signature mismatch of controller c's online
engine, and after an uncorrectable functional read of one of its ECC entries (see
Functional error record). It stays high until software writes 1 to bit c of ``SAFETY_CLEAR`` or
``rst_n`` is asserted. The fault record of controller c (``FAULT_INFO`` and
``FAULT_WHERE`` through ``FAULT_SEL``) holds the first fault since the last clear.

.. list-table::
   :header-rows: 1

   * - Cause
     - ``MACRO``
     - ``ELEM``
     - ``WHERE``
   * - 1, power-up fail
     - the macro of the first log entry
     - its element
     - its logical address
   * - 2, online mismatch
     - the window's macro
     - the first transparent element whose signature differs (0 to 4)
     - the window's first position
   * - 3, uncorrectable functional read
     - the event's macro
     - 0
     - its logical address

When faults of more than one cause arrive in one cycle, the record takes the lowest
cause number (a power-up fail before an online mismatch before an uncorrectable read),
and for cause 3 the uncorrectable event of the lowest macro index. A clear in the
cycle in which a new fault arrives leaves that fault recorded.

Online transparent test (safety build)
--------------------------------------

Each controller has an online engine, enabled by its bit of ``ONLINE_CTRL``. It tests
windows of the controller's macros whose ``ONLINE_MACRO`` bit is set while their owners
keep running. A window is W = ``ONLINE_WORDS`` consecutive positions of one macro.
Position p of a macro with column mux M is physical row p / M and column select p mod M
(column-fast order), at the logical address that the scramble entry gives.

An enabled engine waits ``ONLINE_INTERVAL`` ``clk`` cycles, then takes the next enabled
macro after the previous one in macro index order and that macro's next window. Each
macro's windows start at position 0 and follow each other. The last window of a macro
whose depth is not a multiple of W is shorter, and the window after it starts again at
position 0. The engine raises ``win_req[m]`` and waits for ``win_gnt[m]``. If no grant
counts (see below) within ``ONLINE_TIMEOUT`` cycles, ``win_req[m]`` falls, the window is
skipped, ``ONLINE_COUNT.TIMEOUTS`` counts it, and the engine waits its interval again.
A timeout is not a fault.

The engine runs on its own reset (see Resets) and sees the registers and the run through
its own flops. ``ENABLE`` and ``RUN_STATUS.ACTIVE`` reach it every cycle through
two-stage synchronizers, so it acts on each two cycles after the register shows it. The
engine takes a window two cycles before ``win_req[m]`` rises, and in that cycle it
registers ``ONLINE_WORDS``, ``ONLINE_TIMEOUT``, ``ONLINE_INTERVAL``, its
``ONLINE_MACRO`` bits and which of its macros are held (see the table below). These
registered values serve the window until its release, and the interval that follows it.
A write that lands later takes effect from the next window taken.

A window is taken when it is requested. A window that times out, is withdrawn, is
restored after a reset or is dropped is not repeated: the macro's next window follows
it. Without a grant ``win_req[m]`` stays high for exactly ``ONLINE_TIMEOUT`` cycles,
and for one cycle when ``ONLINE_TIMEOUT`` is 0. The interval starts three cycles after
``ENABLE`` is set, with the value that ``ONLINE_INTERVAL`` holds in the cycle before, and
again when ``win_req`` falls. The next ``win_req`` rises two cycles after the interval has
run out. So the first ``win_req`` rises ``ONLINE_INTERVAL`` + 5 cycles after the response
to the write that sets ``ENABLE``, and ``win_req`` stays low for exactly
``ONLINE_INTERVAL`` + 2 cycles between two requests.
When the engine takes a window while none of its macros is enabled and free, it raises
no request and takes again two cycles later.

A request not yet granted is withdrawn when ``ENABLE`` is cleared, when a run is
active, or when ``rst_n`` or ``func_rst_n[c]`` is asserted, and no window is requested
while any of these holds. ``win_req[m]`` falls in the third cycle after ``ENABLE``
reads 0 or ``RUN_STATUS.ACTIVE`` reads 1, and a grant that counts before then still opens
the window. The engine sees both resets through a synchronizer, so a grant that
arrives in the first cycles of a reset can still open the window. Such a window is
restored and released as for a reset during an open window.

The owner raises ``win_gnt[m]`` when it has no request outstanding. ``win_gnt[m]`` enters
the design through a flop, so the engine and the collar act on a grant one cycle after the
owner drives it. The grant counts in the first cycle g in which ``win_gnt[m]`` is high and
after which ``win_req[m]`` is still high in cycle g + 1, and the window is then granted in
cycle g + 1. For the owner:

* a functional request in cycle g or in cycle g + 1 is still performed;
* ``func_stall[m]`` rises in cycle g + 2 and stays high until the window is released;
* ``win_gnt[m]`` may fall in any cycle after g: one cycle high is enough, and its value
  while the window is open does not matter.

A grant in a cycle after which ``win_req[m]`` is low does not count. A grant first high in
the last cycle of a request, in which the request times out or is withdrawn, therefore
opens no window, and ``func_stall[m]`` does not rise for it. A request of one cycle
(``ONLINE_TIMEOUT`` 0 or 1) is granted only by a grant already high in the cycle before
``win_req[m]`` rises: a grant left high while no window is requested counts in the first
cycle of the next request, so an owner that keeps ``win_gnt[m]`` high is granted every
window at once, with ``func_stall[m]`` high from the request's second cycle. While the
window is open the macro pins come from the engine and no functional request reaches the
macro.

A window runs:

#. a prediction pass, which reads the W words in up order into the engine's window
   buffer and predicts a signature for every read element of the test;
#. transparent March C- in strict order: up(r a, w ~a) up(r ~a, w a) down(r a, w ~a)
   down(r ~a, w a) up(r a), where a is each word's buffered content and every write
   takes its data from the buffer, so each read and its write issue back to back;
#. the comparison of each element's read signature with its prediction, and the
   release, the cycle in which ``win_req[m]`` falls.

``func_stall[m]`` falls with ``win_req[m]`` at the release unless the macro is held for a
run or, after ``func_rst_n[c]``, for its repair load or power-up test (see below).

After the window every word holds its previous contents, unless the macro is faulty.
A signature that differs raises ``safety_error[c]`` with cause 2 (see Fault report) and
nothing else. Signature aliasing, with a probability of about 2^-32 per element, is
the only way a wrong read can go unreported. The online test writes nothing into the
fail log. ``ONLINE_COUNT.WINDOWS`` counts the windows that completed.

The repair outputs of macro m (``mem_spare_row_en``, ``mem_spare_row_addr``,
``mem_spare_col_en`` and ``mem_spare_col_addr``, which drive the repair shells in the
layout build) keep the value they have at the end of cycle g + 1 from cycle g + 2, in
which ``func_stall[m]`` rises, until the release. A ``func_rst_n[c]``, a load or a soft repair that changes the
macro's repair segment in that time reaches the outputs in the release cycle. From then on
they follow the segment again, which holds 0 from the assertion of ``func_rst_n[c]`` until
the reload after it. Every read and write of a window, a write-back after a reset
included, therefore goes through the repair that was in use when the window was granted,
and the owner reads every window word with its previous contents once the reload has
restored that repair. A soft repair that was never programmed is not restored by the
reload, which changes what the owner reads in its rows and columns, inside the window and
outside it (see Repair chain and fuses). Only the outputs are held.
``REPAIR_STATUS.LOADED``, the stall of a macro whose repair is not loaded and everything
that Repair chain and fuses lists as reading the update stage follow the segment at once.

A window of W words lasts at most 16W + 32 ``clk`` cycles, counted from the rise of
``func_stall[m]`` to the release.
The signatures are compared before the release, so that the window is counted and a
mismatch reaches the fault report in the cycle in which ``win_req[m]`` falls.

A completed window of n words (n = W except for a short last window) on a macro of read
latency RL keeps ``func_stall[m]`` high for exactly

    max(n + 1, 2L + RL + 5) + 9n + 2L + RL + 3

``clk`` cycles, with L = ``LINK_STAGES``. The engine issues one operation per cycle, and
the first element waits only for words that the prediction pass has not yet buffered.
Each operation crosses the link to the macro and each read returns across it, so the
window is released 2L + RL + 3 cycles after its last read leaves the engine. A window of
64 words at L = 3 and RL = 2 is offline for 652 cycles, and one of a single word for 33.
A write-back after a reset adds at most n + L + 2 cycles to the window, counted to its
release, which keeps it within 16W + 32 cycles. Where ``func_stall[m]`` stays high after
such a release, it is held by the macro's repair load or power-up test, which are not part
of the window (see the table below).

A START can be held by the engines, with ``RUN_STATUS.ACTIVE`` at 1 and no macro in test
mode. The run goes on from the first cycle, counted from the cycle in which the START is
accepted, in which no engine has a window requested or open and either no engine is
enabled or ``RUN_STATUS.ACTIVE`` read 1 in each of the two cycles before. An engine
counts as enabled while its ``ENABLE`` bit reads 1 and for two cycles after it reads 0.
A START accepted in cycle s while an engine is enabled and no window is requested is
therefore held in cycles s + 1 to s + 3, and its macros enter test mode three cycles later
than without the hold. The results of the last run are cleared when the hold begins, and
every ``ctrl_done`` stays low until the hold ends or the run is aborted, so ``CTRL_BUSY``
reads 1 for every controller and a program write is refused with ``PROG_LOCKED`` throughout
the hold. A controller with no selected macro raises ``ctrl_done`` within a few cycles of
the end of the hold. A request that was up at the START is withdrawn as above unless it
is granted first, and the run then waits for that window's release. No macro is put into
test mode while a window is open, and no window opens while a macro is in test mode.

The open window holds the macro in the collar, so a macro whose run is cleared while its
window is granted enters test mode only at the release, and ``func_stall[m]`` stays high
from the window into test mode. A START held for a window of a macro that it selects does
not clear the run during the window. ``func_stall[m]`` then falls with ``win_req[m]`` at
the release and rises again ``LINK_STAGES`` + 3 cycles later, when the macro enters test
mode, and a functional request in between is performed.

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - ``rst_n`` alone or ``func_rst_n[c]`` alone during an open window
     - the engine stops the test, writes back from the buffer every word it has written
       in this window, then releases the window. It reports no fault and does not count
       the window. At the release ``win_req[m]`` falls, and ``ONLINE_STATUS.OPEN`` and
       ``RESTORE`` read 0 from then. ``func_stall[m]`` falls at the release after
       ``rst_n`` alone, and after ``func_rst_n[c]`` alone on a macro without spares that is
       not flagged ``powerup``. On a macro with spares it stays high after the release
       while the macro's repair is not yet loaded again by the reload that the end of
       ``func_rst_n[c]`` starts. On a ``powerup`` macro it stays high until the macro's
       power-up test releases it (see Power-up run). The registers still follow ``rst_n``,
       so after ``rst_n`` the engine is disabled once the window is released.
   * - ``rst_n`` alone while the online registers are written or a request waits
     - a request not yet granted is withdrawn and not counted. The window's registered
       settings stay as they were taken until the release. After the reset the engine is
       disabled, and the first window after ``ENABLE`` is set again takes the register
       values of that time
   * - ``rst_n`` and ``func_rst_n[c]`` asserted together
     - the engine and its window state are reset, the window is dropped and its words
       may be left complemented. The window's stall ends when the later of the two
       resets is asserted, not at a ``clk`` edge. Where neither a repair load nor a
       power-up test holds the macro, ``func_stall[m]`` falls then, and a request that the
       owner still holds is performed on the next rising edge
   * - a run active (``RUN_STATUS.ACTIVE``)
     - from the fourth cycle in which ``RUN_STATUS.ACTIVE`` reads 1, no window is requested,
       and a requested window that is not yet granted is withdrawn without being counted.
       A request that rises before then is handled as above
   * - START while a window is requested or open
     - the run is accepted and held as above. It puts no macro into test mode and starts
       no lane until every window granted before the withdrawal has been released
   * - a macro whose repair is not loaded, or that is held for its power-up test
     - no window is requested on it. The engine passes over it as if its ``ONLINE_MACRO``
       bit were clear, and its window position does not advance. The hold reaches the
       engine over the link, so a request on the macro comes only after its
       ``func_stall[m]`` has fallen, and ``REPAIR_STATUS.LOADED`` can read 0 for a few
       cycles after that fall
   * - ABORT while a window is open
     - no effect on the window
   * - a write to an online register during a window or a request
     - takes effect from the next window taken. Clearing ``ENABLE`` lets an open window
       finish and withdraws a request not yet granted.

A macro is never in test mode and in an open window at the same time.

APB4 port (safety build)
------------------------

The APB4 slave runs on ``clk`` and reaches the register map of Registers as requester 0
of the register block. ``PADDR`` is the 12-bit byte address. Each transfer performs
exactly one register access, and ``PREADY`` rises in the cycle in which its response is
ready. ``PSLVERR`` is high with ``PREADY`` when the access fails, and ``PRDATA`` then
reads 0. ``PREADY`` is low while the synchronized ``rst_n`` is asserted, so a transfer
in progress at reset waits and is performed after it.

The access is requested in the setup phase and is taken when the register block is
free, so a transfer that meets no other access takes three ``clk`` cycles: the setup
phase and two access cycles. No access is requested in the first cycle after the
synchronized ``rst_n`` ends. A master that keeps ``PSEL`` and ``PENABLE`` high after
``PREADY`` starts no second access.

A write whose ``PSTRB`` is not 4'b1111 is refused with ``BAD_VALUE`` after the address
checks (``UNMAPPED`` and ``READ_ONLY`` come first) and changes nothing. Reads ignore
``PSTRB``. ``PPROT`` is ignored, so every protection level reaches every register.

Layout build
------------

The layout build takes the safety top through layout around real macros of the ASAP7
platform. Its top, ``gmb_top_layout`` (file list ``rtl/layout/gmb_top_layout.f``), holds
``gmb_top_safety`` on the table ``gmb_table_layout_pkg`` (macro list
``rtl/cfg/layout.yaml``) with one controller and five macros, and places one platform
macro per table entry behind a repair shell (``gmb_repair_shell``, or
``gmb_repair_shell_2p`` for the two-port entry). A constant table in the top gives the
words, bits and ports of each entry's platform macro, and the wrappers ``gmb_layout_ram``
and ``gmb_layout_ram_2p`` instantiate the macro of that size. Elaboration stops where an
entry and its platform macro differ in ports. It is not a shipped build.
``LINK_STAGES``, ``LOG_DEPTH`` and ``IDCODE`` keep their defaults of Builds and parameters.

.. list-table::
   :header-rows: 1

   * - Macro
     - Platform macro
     - Table entry (words x bits)
     - Column mux
     - Spare rows
     - Spare columns
     - RL
   * - 0
     - ``fakeram7_256x32``
     - 256 x 32, power-up test
     - 2
     - 0
     - 0
     - 1
   * - 1
     - ``fakeram7_256x34``
     - 256 x 32, rows scrambled
     - 2
     - 0
     - 2
     - 1
   * - 2
     - ``fakeram7_2048x39``
     - 2,040 x 39 raw bits, ECC entry with D = 32, rows scrambled
     - 4
     - 2
     - 0
     - 2
   * - 3
     - ``fakeram7_128x64``
     - 124 x 62, columns scrambled
     - 4
     - 1
     - 2
     - 1
   * - 4
     - ``fakeregfile_128x64``
     - 124 x 62, two-port, rows scrambled
     - 1
     - 1
     - 2
     - 2

The ports of ``gmb_top_layout`` are those of the safety top without the memory side,
which stays inside, and without ``func_mask`` (see Write mask). The functional buses are
narrowed to the table. The table has ``NUM_CTRLS`` = 1, so controllers 1 to 7 do not
exist and the per-controller lines are one bit wide.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Note
   * - ``func_addr[m]``
     - 11
     - ``FUNC_ADDR_W``, below the macro's depth (see Spare rows)
   * - ``func_wdata[m]``, ``func_rdata[m]``
     - 62
     - ``FUNC_DATA_W``, bits above the macro's width are ignored and read 0
   * - ``func_raddr[m]``
     - 11
     - ``FUNC_ADDR_W``, read by the two-port entry only
   * - ``func_ce``, ``func_we``, ``func_re``, ``func_stall``, ``win_req``, ``win_gnt``
     - 5
     - one bit per macro, ``func_re`` read by the two-port entry only
   * - ``func_rst_n``, ``ctrl_done``, ``ctrl_pass``, ``safety_error``
     - 1
     - controller 0

The fakeram7 macros have one port (``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``
and ``rd_out``), no write mask and no spares. A read sampled on a rising edge of ``clk``
returns its word on ``rd_out`` after that edge. The register file of the two-port entry
has a write port (``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in`` and the bit mask
``wmask_in``) and a read port (``rclk``, ``ren_in``, ``raddr_in`` and ``rdata_out``), and
no spares. Both clock pins are driven from ``clk``. A read sampled with ``ren_in`` on a
rising edge returns its word on ``rdata_out`` after that edge, and a read of the word
written on the same edge is undefined.

The two-port shell writes on the rising edge where ``mem_ce`` and ``mem_we`` are both 1
and reads where ``mem_re`` is 1. It steers each port's address through the spare rows
on its own, so a spare row and the spare columns repair both ports, and it drives
``wmask_in`` with ones.

Write mask
~~~~~~~~~~

The fakeram7 macros have no write mask, and the shell of the register file sets every
bit of its mask, so the layout build writes whole words only.
``gmb_top_layout`` has no ``func_mask`` port and drives the safety top's ``func_mask`` with
ones, so every functional write stores all ``width`` data bits of the word at
``func_addr``. The shell has no mask input either, and every write stores the whole macro
word, spare bits included. Test writes and window writes are whole words in every build,
so in the layout build ``mem_mask`` covers every data bit of every write, and the shell
leaves it unread. An owner that needs to change part of a word must read the word and write it
back whole.

Spare columns
~~~~~~~~~~~~~

A macro with C spare columns and a table width of W data bits is W + C bits wide. Macro
bit W + k is spare column k. Every write stores data bit ``mem_spare_col_addr[k]`` in bit
W + k, whether or not the spare is enabled, and stores every data bit in its own bit as
well, replaced bits included. A read takes data bit ``mem_spare_col_addr[k]`` from bit
W + k while ``mem_spare_col_en[k]`` is 1. When both spares name the same bit, spare 0 is
read.

Spare rows
~~~~~~~~~~

A macro with R spare rows, a table depth of D words and a column mux of M has at least
D + R x M words. Spare row k is words D + k x M to D + k x M + M - 1. While
``mem_spare_row_en[k]`` is 1 and the physical row of ``mem_addr``, which the shell forms
through the macro's scrambling table, equals ``mem_spare_row_addr[k]``, the access goes to
word D + k x M + (``mem_addr`` mod M). When both spares name the same row, spare 0 is
used. Spare columns apply inside a spare row as in every other word, so the cell where a
spare row meets a spare column is a cell of its own. An address at or above D reaches a
spare word or, past the macro, wraps within it, so a functional owner must keep its
addresses below D.

The shell steers an access and its read data by the repair outputs of the cycles in
which they pass, and those change only under the rules of Repair chain and fuses. The
contents of a spare are undefined from the moment it is enabled or moved until its cells
are written.

Read latency 2
~~~~~~~~~~~~~~

The shells of macros 2 and 4 have an output register after the column steering. It loads on
every rising edge of ``clk``, so a read sampled on edge k returns its word on
``mem_rdata`` after edge k + 1, for one cycle, as Macro pins defines for RL 2. The
register has no reset and no enable, because the macro's read data changes only after a
read. The other shells pass ``rd_out`` through the column steering to ``mem_rdata`` at RL 1.

Memories of the hub
~~~~~~~~~~~~~~~~~~~

Synthesis of the layout build defines ``GMB_RAM_MACROS``. Every array behind the RAM
wrapper ``gmb_ram_2p`` of over 4,096 bits is then built from the platform's
``fakeregfile_64x64`` macros, and smaller ones from registers. The fail
log of a controller (64 entries of 244 bits) takes four such macros, and the window
buffer of controller 0 (64 words of 62 bits) is built from registers. The hub builds
controller 0 alone, so the build holds four of these macros beside the five macros of the
table.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
     - Measured by
   * - March C-, N words, RL 2
     - run start to ``ctrl_done`` at most 10N + 32 ``clk`` cycles, no bubble at element or direction boundaries
     - ``make test`` (suites ``cycles``, ``cycles_end``, ``cycles_long`` and ``two_port_cycles``, and the ``_l0`` and ``_l3`` configurations of all but ``cycles_long``)
   * - scheduled power-up run over the 32-macro mix of table ``powerup32``
     - at most 1.10 times the larger of the longest single macro test and the budget-weighted total
     - ``make test`` (suite ``powerup``, and on table ``powerup32tp`` suites ``two_port_powerup``, ``two_port_powerup_l0`` and ``two_port_powerup_l3``)
   * - online transparent March C- window of W words
     - offline at most 16W + 32 cycles
     - ``make test`` (suites ``online``, ``two_port_online`` and ``two_port_online_l0``)
   * - clocks
     - ``clk`` 425 MHz and ``tck`` 50 MHz at the ASAP7 slow and fast corners
     - ``make synth`` (both tops, slow corner) and ``make pnr`` (layout build, both corners)
