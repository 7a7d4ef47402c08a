Gerbil-MBIST interface specification
====================================

Gerbil-MBIST tests, diagnoses and repairs up to 128 single-port SRAM macros under
eight controllers. Every macro sits in its own wrapper (``gmb_mem_wrap``), which holds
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
     - data bits
   * - ``col_mux_log2``
     - 0 to 3
     - column mux 1, 2, 4 or 8
   * - ``spare_rows``, ``spare_cols``
     - 0 to 2
     - spare rows and spare columns
   * - ``read_latency``
     - 1 or 2
     - cycles from a read request to its data (RL)
   * - ``weight``
     - 1 to 255
     - power weight charged against the budget while the macro is tested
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

All ports are on ``clk`` except the TAP, which is on ``tck``. ``rst_n``, ``trst_n`` and
``func_rst_n`` are asserted asynchronously and released synchronously inside the block.
Per-macro buses are packed arrays indexed by macro, ``DATA_W`` = 144 and ``ADDR_W`` = 14
bits wide for every macro. Bits above a macro's own width or address range are ignored
on inputs and driven 0 on outputs.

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
     - 8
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
     - 8 each
     - per-controller run done and pass
   * - ``func_ce``, ``func_we``
     - in
     - N each
     - functional chip enable and write enable
   * - ``func_addr``
     - in
     - N x 14
     - functional address
   * - ``func_wdata``, ``func_mask``
     - in
     - N x 144 each
     - functional write data and write mask (``mask[i]`` = 1 writes bit i)
   * - ``func_rdata``
     - out
     - N x 144
     - read data to the owner, equal to ``mem_rdata``
   * - ``func_stall``
     - out
     - N
     - the macro does not accept a functional request
   * - ``mem_ce``, ``mem_we``, ``mem_addr``, ``mem_wdata``, ``mem_mask``
     - out
     - as the functional side
     - macro pins
   * - ``mem_rdata``
     - in
     - N x 144
     - macro read data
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
``safety_error`` per controller, and ``win_req`` and ``win_gnt`` per macro.

Macro pins
----------

The macro samples ``mem_ce``, ``mem_we``, ``mem_addr``, ``mem_wdata`` and ``mem_mask`` on
the rising edge of ``clk``. A read sampled on edge k returns its word on ``mem_rdata``
after edge k + RL - 1, for one cycle. ``mem_rdata`` is undefined in every other cycle.
A write changes only the bits whose mask bit is 1. Test writes always use a full mask
(every bit below the macro's width).

Functional side and collar
--------------------------

While ``func_stall`` is low, the functional pins drive the macro pins combinationally.
While ``func_stall`` is high, a functional request is not performed and the owner must
hold it until the stall falls. ``func_rdata`` always carries ``mem_rdata``.

``func_stall`` of a macro is high:

* while the macro is in test mode, that is from the second ``clk`` cycle after the START
  of a run that selects it (at the latest ``LINK_STAGES`` + 2 cycles after START is
  accepted, and always before its first test operation) until its lane finishes;
* while its repair is not loaded (after ``func_rst_n`` of its controller until the
  repair chain has loaded it).

In test mode no functional input reaches any macro pin, whatever the functional pins do.
A macro that is not selected by the run stays on its functional pins throughout.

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
   * - 31:8
     - ``arg``
     - operation k in bits 2k+9:2k+8 (bit 2k+8 ``invert``, bit 2k+9 ``write``), or the pause length in run cycles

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
map is a bijection on the range of any depth. The 1,536-word macro at column mux 8 has
192 rows and scrambles in blocks of 64 (k = 6).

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
   * - a read issued in run cycle i miscompares
     - its fail entry has stamp i + RL + 5
   * - the lane finishes
     - F = e + RL + 6, where e is the run cycle of its last operation or last pause cycle, or s + 1 for a lane with nothing to issue
   * - its weight returns to the free budget
     - F + 2L + 2
   * - the run ends
     - E = the largest return cycle of the run's lanes, or 0 when the run selects no macro

``RUN_CYCLES`` reads the run cycle count, which stops at E.

The run starts when a write of ``RUN_CTRL.START`` is accepted. Each controller then
loads its program and the run settings into its selected wrappers before run cycle 0.
For March C- on a single macro of N words at RL 2, run start to ``ctrl_done`` takes at
most 10N + 32 ``clk`` cycles (measured by ``make test``).

Scheduler
---------

The budget is captured from ``BUDGET`` at START. A budget of 0 sets no limit, because
every effective weight is then 0. A macro's effective weight is the
smaller of its weight and the budget, so a macro heavier than the whole budget runs
alone. The free budget in run cycle r is the budget less the effective weights of every
started macro whose return cycle is later than r.

In every run cycle r from 0 until no macro is pending, the scheduler starts at most
one macro: the first pending macro in (``rank``, macro index) order whose effective weight
is at most the free budget in run cycle r. Every selected macro is pending from START
until it starts.

Fail log
--------

Every failing read produces one fail entry. Each controller keeps a log of
``LOG_DEPTH`` entries. Entries enter a controller's log in (stamp, macro index) order,
which fully defines the log. Nothing is lost or repeated.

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

This is the bitmap form. A tester draws the physical fail map from ``row``, ``col`` and
``fail_bits`` with the bit line rule of Backgrounds, without the scrambling table.

Stop and resume
---------------

When a controller's log or a lane's internal fail buffer cannot take what may still
arrive, the run clock enable is held low for the whole block and ``RUN_STATUS.STOPPED``
reads 1. Operations in flight and time in run cycles stop together. As entries are popped
from the log, the run clock resumes with the operation after the last one issued.

A stopped run is the unbroken run with time stopped. It issues the same operations in
the same run cycles and gives the same log, entry by entry, the same stamps and the same
``RUN_CYCLES`` as a run with an unbounded log. Only ``clk`` time differs, so a retention
fault, which depends on time, can show differently in a stopped run.

Run results
-----------

``ctrl_done[c]`` and ``ctrl_pass[c]`` are cleared at START. ``ctrl_done[c]`` rises once every
selected macro of controller c has returned its weight and every fail entry of those
macros is in the log. A controller with no selected macro raises ``ctrl_done`` and ``ctrl_pass`` within a
few cycles of START. ``ctrl_pass[c]`` rises with ``ctrl_done[c]`` when none of those macros
logged a fail. ``RUN_STATUS.ACTIVE`` falls once every controller is done.
``MACRO_DONE`` and ``MACRO_FAIL`` give go/no-go per macro.

``RUN_CTRL.ABORT`` ends an active run. Lanes stop issuing within a few cycles, fail
entries not yet in a log are dropped, every macro leaves test mode, every ``ctrl_done``
rises, ``ctrl_pass`` stays low for every controller that had a selected macro that was not
yet done, and ``RUN_STATUS.ABORTED`` reads 1 until the next START. ``RUN_STATUS.ACTIVE``
stays 1 for 2L + 4 ``clk`` cycles after the abort, while fail entries of the aborted run
that are still on the links are dropped, so a START in that time is refused with
``RUN_ACTIVE``. Entries that reached a log before the abort stay in it.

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
     - [7:0] number of macros, [11:8] number of controllers, [12] safety build, [23:16] ``LOG_DEPTH``, [27:24] ``LINK_STAGES``
   * - 0x010
     - ``RUN_CTRL``
     - WO
     - 0
     - [0] ``START``, [1] ``ABORT``, write 1 to act
   * - 0x014
     - ``RUN_CFG``
     - RW
     - 0
     - [1:0] ``ALGO``, [4:2] ``BG``, [12:5] ``WALK_PASSES``, [13] ``COL_FAST``, [14] ``EITHER_DOWN``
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
     - [0] ``UNMAPPED``, [1] ``READ_ONLY``, [2] ``PROG_LOCKED``, [3] ``RUN_ACTIVE``, [4] ``LOG_EMPTY``, [5] ``BAD_VALUE``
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
     - [3:0] ``INDEX`` (0 to 7 element, 8 element count), [6:4] ``CTRL``
   * - 0x064
     - ``PROG_DATA``
     - RW
     - 0
     - the selected element word, or the element count (1 to 8) in [3:0]
   * - 0x070
     - ``LOG_SEL``
     - RW
     - 0
     - [2:0] ``CTRL``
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
     - [0] ``BUSY``, [1] ``DONE``, [2] ``PASS``, [15:8] ``LOG_LEVEL``

``LOG_HEAD`` words read all zeros when the selected log is empty.

.. list-table::
   :header-rows: 1

   * - Word
     - Fields
   * - ``LOG_HEAD0``
     - [0] ``VALID``, [7:1] ``macro``, [10:8] ``elem``, [13:11] ``op``, [16:14] ``bg``, [31:24] ``walk``
   * - ``LOG_HEAD1``
     - [13:0] ``row``, [16:14] ``col``, [31:18] ``addr``
   * - ``LOG_HEAD2``
     - ``stamp``
   * - ``LOG_HEAD3`` to ``LOG_HEAD7``
     - ``fail_bits`` [31:0], [63:32], [95:64], [127:96], and [143:128] in [15:0]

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
   * - a ``RUN_CFG`` write with ``ALGO`` 3 or ``BG`` 6 or 7, a ``PROG_DATA`` element with ``op_count`` 0 or 7 in a non-pause element, an element count of 0 or over 8, ``START`` with ``ROW_FIRST`` above ``ROW_LAST``
     - ``BAD_VALUE``

A write of ``RUN_CTRL`` with both ``START`` and ``ABORT`` set acts as ``ABORT``. ``ABORT``
without an active run does nothing and is no error. A read of a write-only register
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
     - the register map, the error checks and the side effects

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
     - 234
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
     - read data of the last completed access, 0 after a write or an error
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

Update-DR with ``GO`` = 1 queues one register access when the access status is not
BUSY. When it is BUSY, the access is dropped and nothing changes. Update-DR with ``GO``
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
   * - 233:4
     - ignored
     - ``gmb_log_t`` bits 230:1

The entry is the packed ``gmb_log_t`` of ``gmb_pkg``, ``fail_bits`` in its lowest bits
and ``macro`` in its highest. ``VALID`` is 1 when the log status is not BUSY, the held
head belongs to the selected controller and the log was not empty when the head was
fetched. The entry reads all zeros when ``VALID`` is 0.

Update-DR selects the shifted controller. It pops when ``POP`` is 1, the same scan
captured ``VALID`` = 1 and the shifted controller is the selected one. A scan that pops
or changes the controller queues one log transfer, and the log status is BUSY until it
has completed. Any other LOG scan starts no transfer. The selected controller is 0
after ``trst_n`` and Test-Logic-Reset.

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
     - an access (or log transfer) is queued or in flight, or the system side is in reset
   * - 2
     - ERROR
     - the last one completed with an error response, or was cut by ``rst_n``
   * - 3
     - ABORTED
     - the last one was issued while the system side was still in reset and was not performed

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
data) is returned in the cycle after that. One access is accepted per cycle. After an
access that starts or aborts a run, writes the program store or pops a log, no access
is accepted for two cycles, so the next access sees the store, the log head and the
run state that the effect left.

The scheduler raises ``RUN_STATUS.ACTIVE`` after START. For four cycles after a START
pulse the register block treats the run as active, so a second START is refused with
``RUN_ACTIVE`` and a ``PROG_DATA`` write with ``PROG_LOCKED``. ``ABORT`` is passed to the
scheduler only while the run is active in this sense.

A failed access sets exactly one ``ERR`` bit, checked in this order: ``UNMAPPED``,
``READ_ONLY``, ``RUN_ACTIVE`` or ``PROG_LOCKED``, ``BAD_VALUE``, ``LOG_EMPTY``. Its read data
is 0. A log pop of the LOG TDR that finds the log empty sets ``LOG_EMPTY``, like a
``LOG_POP`` write.

The following rules complete the register map of the interface specification.

* An address that is not a multiple of 4 is unmapped.
* ``RUN_SEL`` bits of macros at or above ``NUM_MACROS`` read 0 and ignore writes.
* While ``PROG_SEL.INDEX`` is 9 to 15, ``PROG_DATA`` reads 0 and a write is refused with
  ``BAD_VALUE``. A write of the element count stores [3:0] only.
* ``LOG_STATUS.FULL`` is 1 when the level equals ``LOG_DEPTH``.

Resets of the access path
~~~~~~~~~~~~~~~~~~~~~~~~~

The ``tck`` side of the bridge and the TDRs are reset by ``trst_n``. The ``clk`` side and
the register block are reset by the synchronized ``rst_n``. The ``tck`` side also sees
``rst_n`` through a reset synchronizer (asynchronous assertion), so it reports BUSY at
once, even while ``tck`` is stopped.

.. list-table::
   :header-rows: 1

   * - Event
     - Access path
   * - ``rst_n`` with an access or log transfer queued or in flight
     - the queued request is dropped, the TDR reports BUSY while the system side is in reset and then ERROR for that access. A request still high when the system side leaves reset is acknowledged ABORTED and not performed. The next access completes normally.
   * - a request issued after the ``tck`` side has seen the reset end, while the system side is still in reset
     - ABORTED
   * - ``trst_n``
     - the TDRs and their results return to reset (status READY). A transfer already taken by the system side completes there, one not yet taken never starts, and its response is dropped. The ``tck`` side first waits for the acknowledge to be low, then completes one empty transfer that carries the previous request data unchanged, then resumes.
   * - Test-Logic-Reset by ``tms``
     - the TDRs and their results return to reset. The bridge is not reset, so a queued or in-flight transfer completes in the system domain and its response is dropped. The status reads BUSY until it has completed.

After its own reset the ``clk`` side waits two cycles for the request synchronizer to
fill, then acknowledges a request that is already high with ABORTED. After ``trst_n``
the request data register keeps its value and only the transfer kind is reset, to an
empty transfer. The kinds are encoded so that an empty transfer differs from a register
access or a pop in one bit. A request cut by ``trst_n`` that the ``clk`` side still takes
is therefore performed as it was shifted or not at all. The request data register is
cleared instead while the system side is in reset and no request is high.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - What it alone does
   * - ``rst_n``
     - aborts every run, clears logs, results and registers, and takes every collar out of test mode. Repair outputs are kept. A bridge transfer in flight ends with ERROR or ABORTED, never with a hang.
   * - ``func_rst_n[c]``
     - resets the functional side of controller c's wrappers and marks their repair not loaded, so their stalls rise until the repair is loaded again
   * - ``trst_n``, Test-Logic-Reset
     - resets the TAP and its TDRs. Runs, logs and results are untouched. A transfer cut by it either completes in the system domain or never starts, and its response is lost.

No port accepts a transfer while the logic behind it is in reset. The TAP side reports
BUSY while the system side is in reset, and APB holds ``PREADY`` low until its reset has
ended.

The bridge is a four-phase request and acknowledge handshake. Each side waits after its
own reset for the other's level to return low. A system side that leaves reset and finds
a request already high acknowledges it with ABORTED and does not perform it.

Repair
------

The repair chain, the redundancy analyzer and the fuse controller are not built yet.
Their rules are fixed here so that the units built now do not contradict them.

* The chain passes through every wrapper with spares in macro order. Each segment has a
  shift stage and an update stage, so the repair outputs never change while the chain
  shifts. Shift stages are reset by ``rst_n`` only.
* ``func_rst_n[c]`` clears the update stages and the loaded flags of controller c's
  segments and starts a reload of those segments from the fuses. No other controller's
  repair changes.
* After ``rst_n`` the fuse controller reloads only segments marked not loaded, so a reset
  of the test logic never changes a repair under a running owner.
* At run start an analyzer loads the spares already in use and allocates only free ones.
  A fail in a used spare column needs a free spare row, and a fail in a used spare row
  needs a free spare column. A macro is reported unrepairable only when no assignment of
  its free spares covers every logged fail.

Power-up and online test (safety build)
---------------------------------------

These units are not built yet. Their rules are fixed here.

* The power-up run starts only on controllers whose ``func_rst_n`` was asserted since the
  last power-up run. A lone ``rst_n`` never starts it, so memories under a running owner
  are never overwritten.
* Every macro selected for the power-up run is stalled from reset until its own test has
  finished, including while it waits for the scheduler.
* An online window is ended by ``func_rst_n[c]`` or ``rst_n`` only after the engine has
  restored every word of the window from its buffer. The owner stays stalled until then.
  The engine's window state is reset only when ``rst_n`` and ``func_rst_n[c]`` are both
  asserted.

Hub to wrapper link
-------------------

The link is internal to the shipped tops. Its words are ``gmb_link_down_t`` and
``gmb_link_up_t`` of ``gmb_pkg``, delayed by ``LINK_STAGES`` flops in each direction.
The hub's run clock enable reaches every wrapper with the same delay.

eFuse port
----------

The fuse controller drives a word-addressed read and a bit program interface, each a
request held until its acknowledge. This unit is not built yet and the requests stay low.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
     - Measured by
   * - March C-, N words, RL 2
     - run start to ``ctrl_done`` at most 10N + 32 ``clk`` cycles, no bubble at element or direction boundaries
     - ``make test``
   * - scheduled power-up run over the test plan's 32-macro mix
     - at most 1.10 times the larger of the longest single macro test and the budget-weighted total
     - ``make test`` (safety build)
   * - online transparent March C- window of W words
     - offline at most 16W + 32 cycles
     - ``make test`` (safety build)
   * - clocks
     - ``clk`` 425 MHz and ``tck`` 50 MHz at the ASAP7 slow and fast corners
     - ``make pnr``
