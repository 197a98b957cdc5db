Rancocas SRAM BIST interface specification
==========================================

The SRAM BIST engine (``rlb_mbist_top``) tests up to eight single-port
synchronous SRAMs at speed through their test ports. It runs March algorithms
from a programmable table over a set of data backgrounds, analyzes the fails of
each memory against its spare rows and spare IOs while the test runs, applies
the repair through the memories' repair inputs and retests the repaired
memories. It is a block of its own and does not need the LBIST controller. This
page specifies what you see at its ports and registers. The reference model and
the testbench are written against it.

Everything is synchronous to one clock, ``clk``. A cycle number counts rising
edges of ``clk``. "In cycle *t*" means the value seen between edge *t* and edge
*t* + 1. A register that "is set at the end of cycle *t*" shows its new value in
cycle *t* + 1.

Parameters
----------

Each memory *m* is described by one 16-bit lane, bits [16\ *m* + 15 : 16\ *m*],
of six 128-bit parameters. Lanes at or above ``NUM_MEMS`` are ignored.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Supported range
   * - ``NUM_MEMS``
     - memories
     - 1 to 8
   * - ``MEM_ROWS``
     - physical rows, ``ROWS``
     - 2 to 4,096, any value
   * - ``MEM_COL_MUX``
     - words per row, ``COL_MUX``
     - 1, 2, 4 or 8
   * - ``MEM_DATA_WIDTH``
     - bits per word, ``DW``
     - 4 to 64
   * - ``MEM_SPARE_ROWS``
     - spare rows, ``SR``
     - 0 to 2
   * - ``MEM_SPARE_IOS``
     - spare IOs, ``SI``
     - 0 to 2
   * - ``MEM_READ_LATENCY``
     - read latency, ``RL``
     - 1 or 2

The file lists ``rtl/mbist/rlb_mbist_soc.f`` and ``rtl/mbist/rlb_mbist_small.f``
set the two shipped builds.

.. list-table::
   :header-rows: 1

   * - Memory
     - ``ROWS`` × ``COL_MUX`` × ``DW``
     - ``SR``, ``SI``
     - ``RL``
   * - SoC build, memory 0
     - 256 × 4 × 32
     - 2, 2
     - 1
   * - SoC build, memory 1
     - 128 × 4 × 64
     - 2, 2
     - 2
   * - SoC build, memory 2
     - 256 × 8 × 39
     - 2, 1
     - 1
   * - SoC build, memory 3
     - 64 × 1 × 16
     - 1, 0
     - 1
   * - Small build, memory 0
     - 64 × 4 × 32
     - 1, 1
     - 1

Derived constants:

* ``WORDS`` of a memory is ``ROWS`` · ``COL_MUX``. Its row address has
  ``RB = ceil(log2 ROWS)`` bits and its column address ``CB = log2 COL_MUX``
  bits.
* ``ROW_WIDTH`` is the largest ``RB``, ``ADDR_WIDTH`` the largest ``RB + CB``
  and ``DATA_WIDTH`` the largest ``DW`` of the build. ``IO_WIDTH`` is
  ``ceil(log2 DATA_WIDTH)``.
* ``MAX_RL`` is the largest ``RL`` of the build.
* ``NUM_BIT_BG``, the number of bit-index backgrounds, is
  ``ceil(log2 DATA_WIDTH)``.

Ports
-----

Every output is driven by a flop, and every input is registered before it is
used. Per-memory vectors are flat: memory *m* owns lane *m* of the width given.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction and width
     - Description
   * - ``clk``
     - in
     - the only clock
   * - ``rst_n``
     - in
     - synchronous reset of everything but the repair registers, active low
   * - ``repair_rst_n``
     - in
     - synchronous reset of the repair registers only, active low (the chip's
       power-on reset)
   * - ``paddr``
     - in, 16
     - APB4 byte address; bits 1:0 are ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - APB4 control
   * - ``pwdata``
     - in, 32
     - APB4 write data
   * - ``pstrb``
     - in, 4
     - APB4 write strobes, honoured on every writable register
   * - ``pprot``
     - in, 3
     - accepted and ignored
   * - ``prdata``
     - out, 32
     - APB4 read data
   * - ``pready``, ``pslverr``
     - out
     - APB4 response
   * - ``sm_start``, ``sm_abort``
     - in
     - safety-manager requests, taken on their rising edges
   * - ``mem_test_en``
     - out, ``NUM_MEMS``
     - the memory's wrapper selects the test port
   * - ``mem_ce``, ``mem_we``
     - out, ``NUM_MEMS``
     - access and write enable
   * - ``mem_addr``
     - out, ``NUM_MEMS`` × ``ADDR_WIDTH``
     - word address {row, column}
   * - ``mem_wdata``
     - out, ``NUM_MEMS`` × ``DATA_WIDTH``
     - write data
   * - ``mem_rdata``
     - in, ``NUM_MEMS`` × ``DATA_WIDTH``
     - read data
   * - ``repair_row_en``
     - out, ``NUM_MEMS`` × 2
     - enable of spare row *s* of memory *m* at bit 2\ *m* + *s*
   * - ``repair_row_addr``
     - out, ``NUM_MEMS`` × 2 × ``ROW_WIDTH``
     - row replaced by spare row *s* of memory *m*, lane 2\ *m* + *s*
   * - ``repair_io_en``
     - out, ``NUM_MEMS`` × 2
     - enable of spare IO *s* of memory *m* at bit 2\ *m* + *s*
   * - ``repair_io_index``
     - out, ``NUM_MEMS`` × 2 × ``IO_WIDTH``
     - data bit replaced by spare IO *s* of memory *m*, lane 2\ *m* + *s*
   * - ``bist_active``
     - out
     - high while a session runs
   * - ``done``, ``pass``, ``fail``
     - out
     - session result, held until the next start
   * - ``irq``
     - out
     - level interrupt

Bits of a lane above the memory's own ``RB + CB`` address bits, ``DW`` data
bits, ``RB`` row bits or ``ceil(log2 DW)`` index bits are driven low, and so is
every repair slot at or above the memory's ``SR`` or ``SI``. ``mem_wdata`` is
defined only in write cycles and ``mem_addr`` only in access cycles.

Memory port contract
~~~~~~~~~~~~~~~~~~~~

The memory wrapper belongs to the integrator. It selects the test port while
``mem_test_en`` is high. With ``mem_ce`` high in cycle *t*, a write
(``mem_we`` high) stores ``mem_wdata`` at the end of cycle *t*, and a read
returns its word on ``mem_rdata`` in cycle *t* + ``RL``. The block samples
``mem_rdata`` at the end of that cycle.

The wrapper maps a row to the lowest-numbered enabled spare row whose address
matches, and a data bit to the lowest-numbered enabled spare IO whose index
matches. A spare IO spans the spare rows too, so where a repaired row meets a
repaired IO the bit comes from the spare IO. The repair outputs are synchronous
levels. A change in cycle *t* applies to every access issued in cycle *t* + 2
or later. The block changes them only while the memory has no test access in
flight and leaves that gap before the next access. Outside test mode they change
only by an APB write to the repair registers, by the commit at the end of a
session, or by ``repair_rst_n``.

``mem_test_en`` rises at least two cycles before a memory's first test access
and, at a normal end or an abort, falls only after its last read word has been
sampled. A reset by ``rst_n`` ends test mode at once instead, with reads still
in flight, and the repair outputs then follow the repair registers from the
next cycle. A memory that is not selected keeps ``mem_test_en`` low for the
whole session and is never accessed. The wrapper must hold functional accesses
for two cycles after ``mem_test_en`` falls, because a repair output change in
the cycle in which it falls applies from two cycles later.

Repair outputs
~~~~~~~~~~~~~~

In a cycle in which ``mem_test_en[m]`` is low, the repair outputs of memory *m*
equal its repair registers as they were in the cycle before. In a cycle in
which it is high, they hold the value of the memory's latest pass, loaded in
the pass's first cycle *P* (see Passes): zero in an analysis pass, the memory's
analysis solution in a retest pass, and the repair registers as they were in
cycle *P* - 1 in a go/no-go pass. The one exception is cycle *E* of a repair
session (see Session end), in which every selected memory already shows the
value that the commit writes to its registers, or its unchanged registers when
the commit leaves them alone, so its repair outputs do not change when it
returns to functional use.

Reset
-----

Both resets are synchronous. A reset takes effect at the end of the first cycle
in which its input is low.

``rst_n`` resets every register except the repair registers. From the cycle
after it takes effect until ``rst_n`` rises, ``pready``, ``pslverr``,
``mem_test_en``, ``mem_ce``, ``mem_we``, ``bist_active``, ``done``, ``pass``,
``fail`` and ``irq`` are low, ``prdata`` is zero, and the repair outputs follow
the repair registers as above. ``sm_start``, ``sm_abort`` and APB transfers are
ignored in every cycle in which ``rst_n`` is low. A reset during a session ends
it at once, with no drain, no result on the ports, no status and no commit, and
``rst_n`` low in cycle *E* - 1 cancels the commit of that edge. An ``sm_start``
whose ``done`` has not risen by then is never answered, so the safety manager
must see ``rst_n`` and take a reset after its ``sm_start`` as a failed
self-test. The
cycle after ``rst_n`` rises is a normal cycle, so an APB setup phase or a rise
of ``sm_start`` in that cycle is served. An ``sm_start`` or ``sm_abort`` that is
high in that cycle counts as a rising edge. The APB master must be reset
together with ``rst_n``.

``repair_rst_n`` resets the repair registers to zero and nothing else. A
session in progress goes on. Memories outside test mode show the zero registers
one cycle later, memories in a pass keep their pass value, and the commit at a
normal end writes over the reset values as usual. A commit and a reset of the
repair registers at the same clock edge leave them zero. While ``repair_rst_n``
is low, an APB access to a repair register, read or write, is refused with
``pslverr``. An access in the first cycle after ``repair_rst_n`` rises works.

Port timing
-----------

Every input is sampled by a flop and every output comes from one, in the
single clock domain of ``clk``. The block is timed on the assumption that the
flops at the far end of each port, the memories' test-port registers among
them, are clocked by the same tree, with an arrival within 60 ps of the
block's own flops. The route outside the block may take 40% of the cycle for
the APB, safety-manager, reset, result and ``bist_active`` ports and 60% for
the memory test ports, the read data and the repair outputs. A receiving flop
may need up to 10 ps of hold near the block and 30 ps at a memory, and a
driving flop's output changes no earlier than 20 ps after its edge.

APB port
--------

The port is an APB4 slave with a fixed single wait state, with the conventions
of the LBIST block. An access has a setup cycle (``psel`` high, ``penable``
low), a first access cycle (``penable`` high, ``pready`` low) and a completion
cycle (``pready`` high). ``pslverr`` is valid in the completion cycle. The first
access cycle is the access's *decision cycle*: a write takes effect at the end
of it, and a read returns the value that the register holds during it. A setup
cycle in the decision cycle of an open access breaks the protocol and is
ignored, and the open access completes as addressed.

An access is refused with ``pslverr`` high, and a refused write changes
nothing, in these cases:

* the address is not in the register map, which includes the per-memory
  registers of a memory at or above ``NUM_MEMS``;
* a write to ``CTRL`` while ``LOCK`` is set;
* a write to ``SESSION_CFG``, ``BACKGROUND``, ``PAUSE_CYCLES``, an ``ALGO``
  entry or a repair register while the block is busy or ``LOCK`` is set;
* a read or write of a repair register while ``repair_rst_n`` is low.

Each condition is evaluated in the access's decision cycle.

A write to a read-only register is ignored without an error. ``pstrb`` selects
the bytes written, and bytes with a low strobe keep their value. It is ignored
on reads.

Registers
---------

All registers are 32 bits wide at word addresses. Bits not listed read zero and
ignore writes, and so does a field bit that the build does not implement.
Access types: RO read only, RW read and write, W1 write one to act (reads
zero), W1S write one to set (cleared only by ``rst_n``), W1C write one to clear.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x524C_4D42
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - ``NUM_MEMS`` [3:0], ``MAX_RL`` [9:8], ``NUM_BIT_BG`` [14:12],
       algorithm entries (16) [20:16], log entries (16) [28:24]
   * - 0x020
     - ``CTRL``
     - see fields
     - 0
     - ``START`` [0] W1, ``ABORT`` [1] W1, ``LOCK`` [8] W1S, which reads 1 once
       set
   * - 0x024
     - ``STATUS``
     - RO
     - 0
     - session status
   * - 0x028
     - ``CFG_ERROR``
     - RO
     - 0
     - causes of the last refused start
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt events
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x040
     - ``SESSION_CFG``
     - RW, shadowed
     - see fields
     - ``MEM_SELECT`` [7:0], ``ANALYSIS`` [8], ``SERIAL`` [9],
       ``FAST_ROW`` [10], ``ALGO_LENGTH`` [20:16]
   * - 0x044
     - ``BACKGROUND``
     - RW, shadowed
     - see fields
     - ``SOLID`` [0], ``CHECKER`` [1], ``ROW_STRIPE`` [2], ``COL_STRIPE`` [3],
       ``BIT_INDEX`` [13:8]
   * - 0x048
     - ``PAUSE_CYCLES``
     - RW, shadowed
     - 0
     - length of every pause element in cycles [31:0]
   * - 0x050
     - ``LOG_HEAD0``
     - RO
     - 0
     - head log entry: ``MEM`` [2:0], ``RETEST`` [3], ``ROUND`` [6:4],
       ``BACKGROUND`` [11:8], ``ELEMENT`` [15:12], ``OPERATION`` [18:16],
       ``VALID`` [31]
   * - 0x054
     - ``LOG_HEAD1``
     - RO
     - 0
     - head log entry: ``ROW`` [11:0], ``COLUMN`` [18:16]
   * - 0x058
     - ``LOG_MASK_LO``
     - RO
     - 0
     - head log entry: fail mask bits 31:0
   * - 0x05C
     - ``LOG_MASK_HI``
     - RO
     - 0
     - head log entry: fail mask bits 63:32
   * - 0x060
     - ``LOG_COUNT``
     - RO
     - 0
     - entries in the log [4:0]
   * - 0x064
     - ``LOG_DROPPED``
     - RO
     - 0
     - fail events not logged in this session [31:0]
   * - 0x068
     - ``LOG_POP``
     - W1
     - 0
     - ``POP`` [0] removes the head entry
   * - 0x080 + 4\ *e*
     - ``ALGO[e]``
     - RW
     - March C-
     - algorithm element *e*, *e* < 16
   * - 0x100 + 0x10\ *m*
     - ``MEM_STATUS[m]``
     - RO
     - 0
     - ``STATE`` [2:0], ``ROWS_USED`` [5:4], ``IOS_USED`` [9:8],
       ``BAD_ROWS`` [13:12], ``BAD_IOS`` [17:16]
   * - 0x104 + 0x10\ *m*
     - ``MEM_FAILS[m]``
     - RO
     - 0
     - fail events of memory *m* in this session [31:0]
   * - 0x108 + 0x10\ *m*
     - ``MEM_GEOM0[m]``
     - RO
     - build
     - ``ROWS`` [12:0], ``COL_MUX`` [19:16], ``DW`` [30:24]
   * - 0x10C + 0x10\ *m*
     - ``MEM_GEOM1[m]``
     - RO
     - build
     - ``SR`` [1:0], ``SI`` [5:4], ``RL`` [9:8]
   * - 0x200 + 0x10\ *m* + 4\ *s*
     - ``REPAIR_ROW[m][s]``
     - RW, ``repair_rst_n``
     - 0
     - spare row *s* < 2: ``ROW`` [11:0], ``EN`` [31]
   * - 0x208 + 0x10\ *m*
     - ``REPAIR_IO[m]``
     - RW, ``repair_rst_n``
     - 0
     - spare IO 0: ``INDEX`` [5:0], ``EN`` [7]; spare IO 1: ``INDEX``
       [13:8], ``EN`` [15]
   * - 0x20C + 0x10\ *m*
     - reserved
     - RO
     - 0
     - reads zero

The per-memory registers exist for *m* < ``NUM_MEMS``. In ``REPAIR_ROW`` and
``REPAIR_IO``, a slot at or above the memory's ``SR`` or ``SI`` and address or
index bits at or above its ``RB`` or ``ceil(log2 DW)`` are not implemented.

Shadowed registers have a staging copy, which APB reads and writes, and a shadow
copy, which the session uses and which is loaded when a start wins arbitration.
Staging writes are refused while the block is busy, so the shadow only differs
from the staging copy for a write in the arbitration cycle itself (see Starting
a session).

Session configuration
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - Reset
   * - ``MEM_SELECT``
     - memories tested, bit *m* for memory *m*; all eight bits are stored
     - every implemented memory
   * - ``ANALYSIS``
     - 1 repair analysis with retest, 0 go/no-go with the repair registers
     - 0
   * - ``SERIAL``
     - 1 one memory at a time in ascending order, 0 all selected memories in
       each pass
     - 0
   * - ``FAST_ROW``
     - 1 the row counter is the inner loop, 0 the column counter is
     - 0
   * - ``ALGO_LENGTH``
     - elements used, ``ALGO[0]`` to ``ALGO[ALGO_LENGTH - 1]``; all five bits
       are stored
     - 6
   * - ``SOLID`` ... ``COL_STRIPE``
     - enables of backgrounds 0 to 3
     - ``SOLID`` set
   * - ``BIT_INDEX``
     - enable of bit-index background *k* at bit 8 + *k*, *k* < ``NUM_BIT_BG``
     - all implemented bits set
   * - ``PAUSE_CYCLES``
     - idle cycles of a pause element
     - 0

The reset configuration is an in-field go/no-go run of March C- with the solid
and every bit-index background over all memories, so ``sm_start`` works
without programming.

Algorithm elements
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``PAUSE``
     - 1 pause element, 0 March element
   * - 1
     - ``DOWN``
     - 1 descending address order, 0 ascending
   * - 4:2
     - ``NOPS``
     - operations per address minus one (1 to 8 operations)
   * - 16 + 2\ *k*
     - ``WRITE[k]``
     - operation *k* writes (1) or reads (0)
   * - 17 + 2\ *k*
     - ``INVERT[k]``
     - operation *k* uses the inverted background

A pause element leaves every memory idle for ``PAUSE_CYCLES`` cycles, and its
other fields are ignored. The table resets to March C-, ⇕(w0); ⇑(r0,w1);
⇑(r1,w0); ⇓(r0,w1); ⇓(r1,w0); ⇕(r0), with ⇕ run ascending:

.. list-table::
   :header-rows: 1

   * - Entry
     - Element
     - Reset value
   * - 0
     - ⇑(w0)
     - 0x0001_0000
   * - 1
     - ⇑(r0,w1)
     - 0x000C_0004
   * - 2
     - ⇑(r1,w0)
     - 0x0006_0004
   * - 3
     - ⇓(r0,w1)
     - 0x000C_0006
   * - 4
     - ⇓(r1,w0)
     - 0x0006_0006
   * - 5
     - ⇑(r0)
     - 0x0000_0000
   * - 6 to 15
     - ⇑(r0)
     - 0x0000_0000

Bits 15:5 are not implemented.

Backgrounds
~~~~~~~~~~~

The background value of bit *i* of the word at row *r* and column *c* is, with
``x[0]`` the lowest bit of *x*:

.. list-table::
   :header-rows: 1

   * - Index
     - Background
     - Bit value
   * - 0
     - solid
     - 0
   * - 1
     - checkerboard
     - ``r[0] ^ c[0] ^ i[0]``
   * - 2
     - row stripe
     - ``r[0]``
   * - 3
     - column stripe
     - ``c[0] ^ i[0]``
   * - 4 + *k*
     - bit index *k*
     - ``i[k]``

A write stores the background value, inverted when ``INVERT`` is set, and a
read expects the same. A memory with ``DW`` at most 2\ :sup:`k` sees bit-index
background *k* as solid. The algorithm runs once for every enabled background,
in ascending index order.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - ``BUSY``
     - the block is busy (see Starting a session)
   * - 1
     - ``DONE``
     - same as the ``done`` port
   * - 2
     - ``PASS``
     - same as the ``pass`` port
   * - 3
     - ``FAIL``
     - same as the ``fail`` port
   * - 4
     - ``ABORTED``
     - the last session was aborted
   * - 5
     - ``CFG_ERR``
     - the last start was refused for its configuration
   * - 6
     - ``SM_SESSION``
     - the last accepted or refused start came from ``sm_start``
   * - 7
     - ``SM_MISSED``
     - an ``sm_start`` was ignored because the block was busy with this
       session

``ABORTED``, ``CFG_ERR``, ``SM_SESSION`` and ``SM_MISSED`` are cleared when a
start wins arbitration, and then describe that start and its session.

CFG_ERROR
~~~~~~~~~

Each bit is a cause of the last refused start, and every cause that applies is
set. The register is cleared when a start wins arbitration.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - ``MEM_SELECT`` is zero or selects a memory at or above ``NUM_MEMS``
   * - 1
     - ``ALGO_LENGTH`` is 0 or above 16
   * - 2
     - no implemented background is enabled
   * - 3
     - ``PAUSE_CYCLES`` is 0 and one of the elements used is a pause element;
       the elements used are the first ``ALGO_LENGTH`` entries, or all 16 when
       ``ALGO_LENGTH`` is above 16
   * - 4
     - ``ANALYSIS`` is 1 and no element used is a March element with a read
       operation, because such a session would end every memory ``CLEAN`` and
       clear its repair registers

IRQ_STATUS and irq
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - ``DONE``: ``done`` rose
   * - 1
     - ``FAIL``: ``done`` rose with ``fail``
   * - 2
     - ``ABORT``: a session was aborted
   * - 3
     - ``CFG_ERR``: a start was refused for its configuration
   * - 4
     - ``START_IGNORED``: a start request was ignored
   * - 5
     - ``LOG_DROP``: a fail event was not logged

An event sets its bit in the cycle in which the matching port, ``STATUS`` or
``LOG_DROPPED`` change becomes visible. ``START_IGNORED`` sets in cycle *R* + 2
of the ignored request. A W1C write clears the bits written with one at the end
of its decision cycle. When a W1C write and an event act on the same bit at the
same clock edge, the event wins. ``irq`` is high in cycle *t* + 1 exactly when
``IRQ_STATUS & IRQ_ENABLE`` is nonzero in cycle *t*.

Sessions
--------

Starting a session
~~~~~~~~~~~~~~~~~~

A start request comes from a write of one to ``CTRL.START`` or from a rising
edge of ``sm_start``. Its request cycle *R* is the write's decision cycle, or
the cycle in which ``sm_start`` is high at the port after a cycle in which it
was low, so a pulse held for several cycles is one request. Requests are
arbitrated in cycle *R* + 1 with this priority: abort, then ``sm_start``, then
the APB start. A start that loses to ``sm_start``, or to an abort that acts on a
busy block, in the same cycle is ignored. An abort that finds the block idle
does nothing and does not stop a start in the same cycle. Every ignored start,
including one that loses a tie, sets ``IRQ_STATUS.START_IGNORED`` in cycle
*R* + 2.

The block is *busy* from cycle *R* + 2 of a start that wins arbitration until
the cycle before ``done`` rises, or until the end of an abort (below). A start
arbitrated while the block is busy is ignored. An ``sm_start`` ignored because
the block is busy, one that loses to an abort in the same cycle or is
arbitrated during an abort's drain included, also sets ``STATUS.SM_MISSED`` in
cycle *R* + 2 of that request. The running session then ends with ``fail``,
because the safety manager cannot tell that session from its own, and an abort
ends it with ``done`` and ``fail`` (Aborting a session).

When a start wins arbitration, ``done``, ``pass``, ``fail``, ``CFG_ERROR``,
``STATUS.ABORTED``, ``CFG_ERR`` and ``SM_MISSED``, every ``MEM_STATUS`` and
``MEM_FAILS``, the log and ``LOG_DROPPED`` are zero from cycle *R* + 2, and
``SM_SESSION`` shows the source of the start. The shadow registers are loaded at
the end of cycle *R* + 1, so a staging write whose decision cycle is *R* or
earlier is part of the session and one in cycle *R* + 1 is kept for the next. An
``ALGO`` or repair register write whose decision cycle is *R* + 1 or earlier is
used by the session.

The configuration is checked in cycle *R* + 2 against the rules of
``CFG_ERROR``. In cycle *B* = *R* + 4:

* if the start is accepted, ``bist_active`` rises and the first pass begins
  (*P* = *B*);
* if it is refused, ``done`` and ``fail`` rise, ``STATUS.CFG_ERR`` and
  ``CFG_ERROR`` show the causes, and ``IRQ_STATUS.DONE``, ``FAIL`` and
  ``CFG_ERR`` are set. Nothing else happens.

Passes
~~~~~~

A session is a series of passes. A pass runs the whole algorithm, once for each
enabled background, over a set of memories. Its *slots* are consecutive cycles
with no gap, one slot per operation and per pause cycle:

* for each enabled background in ascending index order,
* for each element from 0 to ``ALGO_LENGTH`` - 1,
* a pause element has ``PAUSE_CYCLES`` idle slots, and a March element has
  ``NOPS`` + 1 slots for each of ``WMAX`` address steps, where ``WMAX`` is the
  largest ``WORDS`` among the memories of the pass. Slot *k* of step *j* is
  operation *k* at step *j*.

A pass therefore has exactly

   ``SLOTS`` = (enabled backgrounds) · ( Σ over March elements of
   (``NOPS`` + 1) · ``WMAX`` + Σ over pause elements of ``PAUSE_CYCLES`` )

slots. At step *j* of an element, a memory with ``WORDS`` above *j* accesses the
*j*-th word of its own order for that element, and a memory with ``WORDS`` at
or below *j* is idle. Ascending order with ``FAST_ROW`` = 0 visits (row 0,
column 0), (0, 1), ... (0, ``COL_MUX`` - 1), (1, 0), and so on, and with
``FAST_ROW`` = 1 it visits (0, 0), (1, 0), ... (``ROWS`` - 1, 0), (0, 1), and
so on. Descending order visits the exact reverse. ``mem_addr`` is
row · ``COL_MUX`` + column.

For a pass that begins in cycle *P*:

* in cycle *P*, ``mem_test_en`` of every memory of the pass is high and its
  repair outputs show the pass value;
* the first slot is in cycle *P* + 2, and the accesses of slot *n* are on the
  memory ports in cycle *P* + 2 + *n*;
* with the last slot in cycle *Z* = *P* + 1 + ``SLOTS``, the next pass begins,
  or the session ends, in cycle *Z* + ``MAX_RL`` + 6;
* in a go/no-go session, ``mem_test_en`` of a memory stays high from *P*
  through *Z* + ``MAX_RL`` + 5, so it stays high across consecutive passes of
  the same memory;
* in a repair session, ``mem_test_en`` of a memory stays high from *P* of its
  first pass through *E* - 1, so a memory never returns to functional use
  between its passes or before the commit.

A pass thus takes ``SLOTS`` + ``MAX_RL`` + 7 cycles from its first cycle to the
next pass's, which is at most 9 cycles beyond its slots.

Compare and fail events
~~~~~~~~~~~~~~~~~~~~~~~

A read whose returned word, in the memory's ``DW`` bits, differs from the
expected word is a fail event. Its fail mask is the bitwise difference. Each
fail event adds one to the memory's ``MEM_FAILS`` and is offered to the fail
log, in every kind of pass.

Go/no-go sessions
~~~~~~~~~~~~~~~~~

With ``ANALYSIS`` = 0, a session has one pass over all selected memories, or
with ``SERIAL`` = 1 one pass for each selected memory in ascending order. The
memories see their repair registers. A memory ends ``CLEAN`` with no fail event
and ``FAILED`` otherwise.

Repair sessions
~~~~~~~~~~~~~~~

With ``ANALYSIS`` = 1, a memory goes through rounds. Round 0 is an analysis pass
with the repair outputs at zero, in which the memory's analyzer sees every fail
event. A memory with no fail event in round 0 ends ``CLEAN``. A memory whose
analysis finds no solution ends ``UNREPAIRABLE``. Every other memory then gets a
retest pass with its solution applied. A memory with no fail event in its
retest ends ``REPAIRED``.

A fail event in a retest marks spares as bad. Each failing bit that a spare IO
serves marks that spare IO, and when some failing bit is not served by a spare
IO, a spare row that serves the event's row is marked. A spare serves what the
wrapper maps to it under the memory's current repair outputs. A memory whose
retest failed and marked at least one new spare gets another round: an
analysis pass with only its good spares, then a retest if a solution is found.
A memory whose retest marked no new spare ends ``RETEST_FAILED``. The rounds
are numbered 0, 1, 2 and so on, and there are at most ``SR`` + ``SI`` + 1.

In a parallel session each round has one analysis pass over every memory that
needs it and one retest pass over every memory with a solution, so the round 0
analysis pass covers all selected memories. Round *n* + 1 begins after the
retest pass of round *n*. A serial session runs all rounds of one memory before
it starts the next memory. Passes with no memory are skipped.

Repair analysis
~~~~~~~~~~~~~~~

Each memory has one analyzer for each ordering of ``SR`` row choices and ``SI``
IO choices, C(``SR`` + ``SI``, ``SR``) of them. The orderings are numbered in
lexicographic order with a row choice before an IO choice. For ``SR`` = ``SI``
= 2 they are RRII, RIRI, RIIR, IRRI, IRIR and IIRR, numbered 0 to 5. At the
start of an analysis pass every analyzer is empty and has the memory's good
spare rows and good spare IOs as its limits.

For each fail event (row, mask), in the order in which the reads are issued,
every analyzer that has not failed does this:

#. if the row is one of its allocated rows, nothing;
#. otherwise it clears the mask bits of its allocated IOs and takes the
   remaining failing bits in ascending order, each with its next choice: a row
   choice allocates the row and covers the rest of the word, and an IO choice
   allocates that bit's IO;
#. an analyzer that needs a choice after its last one, or a row or IO choice
   beyond its limit, has failed.

At the end of the pass the solution comes from the analyzer that has not failed
and has allocated the fewest spares in all, the lowest-numbered on a tie. With
no such analyzer there is no solution. The *k*-th row that the chosen analyzer
allocated goes to the *k*-th good spare row in ascending slot order, and
likewise for IOs. A solution sets ``EN`` and the address or index of each slot
that it uses, and leaves every other slot zero.

Session end
~~~~~~~~~~~

After the last pass, with its last slot in cycle *Z*, the session ends in cycle
*E* = *Z* + ``MAX_RL`` + 6. In cycle *E*:

* ``done`` rises, ``bist_active`` is low, and ``pass`` or ``fail`` is set;
* every ``MEM_STATUS``, which reads zero from *R* + 2 until then, shows the
  memory's final state, spares and bad spares;
* ``IRQ_STATUS.DONE``, and ``FAIL`` with ``fail``, are set;
* in a repair session the repair registers hold the committed values, every
  ``mem_test_en`` is low, and the repair outputs of every selected memory show
  the committed value, or the unchanged registers of a memory that the commit
  leaves alone. A ``repair_rst_n`` that clears the registers at the commit's
  edge makes them follow the zero registers from *E* + 1.

``pass`` is high when every selected memory ended ``CLEAN`` or ``REPAIRED`` and
no ``sm_start`` was missed, and ``fail`` is high otherwise. ``done``, ``pass``
and ``fail`` hold until the next start wins arbitration.

The commit of a repair session takes effect at the end of cycle *E* - 1, so an
APB read whose decision cycle is *E* - 1 still returns the old value. It writes
the repair registers of every selected
memory that ended ``CLEAN`` (every slot zero) or ``REPAIRED`` (its final
solution). The registers of an ``UNREPAIRABLE`` or ``RETEST_FAILED`` memory,
and of every memory in a go/no-go session, are not changed.

.. list-table::
   :header-rows: 1

   * - ``STATE``
     - Meaning
   * - 0
     - ``NOT_TESTED``
   * - 1
     - ``CLEAN``
   * - 2
     - ``REPAIRED``
   * - 3
     - ``UNREPAIRABLE``
   * - 4
     - ``RETEST_FAILED``
   * - 5
     - ``FAILED`` (go/no-go)

``ROWS_USED`` and ``IOS_USED`` count the enabled slots of a ``REPAIRED``
memory's committed solution and are zero otherwise. Bit *s* of ``BAD_ROWS`` is
set when spare row *s* was marked bad in the session, and bit *s* of
``BAD_IOS`` when spare IO *s* was.

Aborting a session
~~~~~~~~~~~~~~~~~~

An abort request comes from a write of one to ``CTRL.ABORT`` or a rising edge
of ``sm_abort``. Its request cycle *Q* is defined like *R*, and it is
arbitrated in cycle *Q* + 1. An abort while the block is not busy does
nothing, and neither does an abort arbitrated while an earlier abort drains, up
to and including cycle *Q* + 2 + ``MAX_RL`` of the earlier one.
An abort that is arbitrated while the block is busy ends the session:

* the memory pins and the repair outputs follow the session schedule up to and
  including cycle *Q* + 2, except that an abort arbitrated in *E* - 1 keeps
  the committed value of cycle *E* off the repair outputs (below);
* from cycle *Q* + 3 no memory is accessed, and the reads in flight are
  discarded: a read issued in cycle *Q* - ``RL`` or earlier still makes its fail
  event, and a later read makes none;
* ``mem_test_en`` keeps its value of cycle *Q* + 2, and so do the repair
  outputs of each memory whose ``mem_test_en`` is high then, and
  ``bist_active`` keeps its value of cycle *Q* + 1, until cycle *Q* + 2 +
  ``MAX_RL``;
* in cycle *Q* + 3 + ``MAX_RL``, every ``mem_test_en`` and ``bist_active`` are
  low, ``STATUS.BUSY`` is low, and ``STATUS.ABORTED`` and
  ``IRQ_STATUS.ABORT`` are set. A start arbitrated in that cycle or later is
  served.

``done``, ``pass`` and ``fail`` are low from *Q* + 2 to *Q* + 2 + ``MAX_RL``,
nothing is committed, and ``MEM_STATUS`` keeps its cleared value.
``MEM_FAILS``, the log and ``LOG_DROPPED`` keep what they took. In cycle *Q* +
3 + ``MAX_RL``, ``done`` and ``fail`` rise, and ``IRQ_STATUS.DONE`` and
``FAIL`` are set, when the session carries a claim of the safety manager: its
start came from ``sm_start``, or ``SM_MISSED`` is set in that cycle. Otherwise
they stay low. Every ``sm_start`` is thus answered by a ``done`` unless
``rst_n`` ends the session (Reset).

An abort arbitrated in cycle *E* - 1 still acts, so ``done`` does not rise in
*E* and the repair outputs in *E* follow the registers. An abort arbitrated in
*R* + 2 or *R* + 3 acts on that start before *B*: ``bist_active`` does not rise,
``done`` rises only as above, and ``CFG_ERROR`` and ``STATUS.CFG_ERR`` stay
clear even for a configuration that the check refuses. When the start was
accepted and the abort is arbitrated in *R* + 3, ``mem_test_en`` of the first
pass's memories still rises in *B* = *Q* + 2, as the schedule has it. A start
and an abort arbitrated in the same cycle while the block is busy: the abort
acts and the start is ignored, and an ``sm_start`` ignored this way sets
``SM_MISSED``, so ``done`` and ``fail`` rise in *Q* + 3 + ``MAX_RL``.

The results of a session depend only on its configuration and the memories'
contents and faults when it starts. A cell that a fault keeps from being written
can hold a value from an aborted session, so a restarted session gives the
results that the memories' contents at its start call for, which need not be
those of the first run.

Fail log
--------

The log is a first-in first-out queue of 16 entries. In each cycle it takes at
most one fail event: the one of the lowest-numbered memory, if it holds fewer
than 16 entries at the start of the cycle. Every other fail event of that cycle
adds one to ``LOG_DROPPED`` and sets ``IRQ_STATUS.LOG_DROP``, so the logged
entries, those already popped and ``LOG_DROPPED`` add up to the sum of
``MEM_FAILS``. An entry holds the memory, ``RETEST`` (1 in a retest pass),
``ROUND``, the background index, the element, the operation *k*, the row, the
column and the fail mask.

A fail event is visible in the log and in ``MEM_FAILS`` from cycle *s* + ``RL``
+ 3 of its read in cycle *s*. ``LOG_HEAD0`` to ``LOG_MASK_HI`` show the oldest
entry and read zero when the log is empty. A write of one to ``LOG_POP.POP``
removes the head entry at the end of its decision cycle, and does nothing when
the log is empty. A pop and a taken event in the same cycle both act.
