Rancocas-LBIST interface specification
======================================

Rancocas-LBIST is a logic BIST controller for a scan-inserted core under test
(CUT). It fills every scan chain from a pseudo-random pattern generator (PRPG)
through a phase shifter, pulses the CUT's clock gates for shift and at-speed
capture, and compacts every unloaded response through an X-masking XOR
compactor into a multiple-input signature register (MISR), whose final value is
compared with a golden signature. This page specifies what you see at the ports
and registers. It is complete enough to build a reference model from, and the
testbench is written against it.

Everything is synchronous to one clock, ``clk``. A cycle number in this page
counts rising edges of ``clk``. "In cycle *t*" means the value seen between edge
*t* and edge *t+1*. A flop that "is set at the end of cycle *t*" shows its new
value in cycle *t+1*.

Parameters
----------

The block is one parameterized design. The two shipped builds are set by the
file lists ``rtl/rlb_small.f`` and ``rtl/rlb_large.f``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Small build
     - Large build
     - Supported range
   * - ``NUM_CHAINS``
     - scan chains
     - 64
     - 1,024
     - 16 to 2,048
   * - ``MAX_CHAIN_LENGTH``
     - largest shift length
     - 512
     - 256
     - 1 to 4,096
   * - ``LONGEST_CHAIN``
     - length of the CUT's longest chain, set by the integrator
     - 512
     - 256
     - 1 to ``MAX_CHAIN_LENGTH``
   * - ``NUM_CHANNELS``
     - scan channels in and out
     - 4
     - 16
     - 1 to 32
   * - ``PRPG_WIDTH``
     - PRPG stages in LBIST mode
     - 32
     - 64
     - 16 to 64
   * - ``DECOMP_WIDTH``
     - ring generator stages in deterministic mode
     - 64
     - 64
     - ``PRPG_WIDTH`` to 64
   * - ``MISR_WIDTH``
     - MISR stages
     - 32
     - 64
     - 16 to 64
   * - ``NUM_DOMAINS``
     - clock domains
     - 8
     - 8
     - 1 to 8
   * - ``NUM_GROUPS``
     - chain groups for weighting and low-toggle fill
     - 8
     - 32
     - 1 to 32
   * - ``SEED_ENTRIES``
     - seed table entries
     - 16
     - 16
     - 1 to 16
   * - ``MASK_ENTRIES``
     - mask table entries
     - 64
     - 64
     - 1 to 64

Derived constants used below:

* Chain *i* belongs to group ``i mod NUM_GROUPS`` and feeds output channel
  ``i mod NUM_CHANNELS``.
* ``FANIN = ceil(NUM_CHAINS / NUM_CHANNELS)`` chains feed each channel.
  ``TREE_STAGES`` is 1 when ``FANIN`` is at most 64 and 2 otherwise.
* ``D = TREE_STAGES + 2`` is the unload latency, from a shift pulse to the
  channel output and MISR update that it causes.

Ports
-----

Every output is driven by a flop, and every input is registered before it is
used.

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
     - synchronous reset, active low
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
   * - ``chan_in``
     - in, ``NUM_CHANNELS``
     - scan-in channels from the pads (used in deterministic mode)
   * - ``chan_out``
     - out, ``NUM_CHANNELS``
     - compacted scan-out channels to the pads
   * - ``chain_si``
     - out, ``NUM_CHAINS``
     - scan-in of every CUT chain
   * - ``chain_so``
     - in, ``NUM_CHAINS``
     - scan-out of every CUT chain
   * - ``scan_en``
     - out, ``NUM_DOMAINS``
     - scan enable per clock domain
   * - ``cut_clk_en``
     - out, ``NUM_DOMAINS``
     - enable for the chip's clock gate of each domain, carrying shift and
       capture pulses
   * - ``bist_active``
     - out
     - high while the block owns ``scan_en``, ``cut_clk_en`` and ``chain_si``
   * - ``done``, ``pass``, ``fail``
     - out
     - session result, held until the next start
   * - ``irq``
     - out
     - level interrupt

Timing contract with the CUT
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When ``cut_clk_en[d]`` is high in cycle *t*, every flop of domain *d* takes one
clock edge at the end of cycle *t*. The clock gate latches the enable in the
low phase of ``clk``. ``chain_si[i]`` holds the bit for that edge during cycle
*t*, and ``chain_so[i]`` as sampled at the end of cycle *t* is the bit that the
edge shifts out of the chain. A pulse while ``scan_en[d]`` is high is a shift
pulse, and a pulse while it is low is a capture pulse.

The integrator must make ``scan_en`` reach every flop of its domain within
``min(SETTLE, N + 3)`` cycles, where ``SETTLE`` and ``N`` are the programmed
settle time and shift divider below. The fall gets ``SETTLE`` cycles before the
first capture pulse, and the rise gets ``N + 3`` cycles before the next shift
pulse.

Port timing
~~~~~~~~~~~

Every input is sampled by a flop and every output comes from one, in the
single clock domain of ``clk``. The block is timed on the assumption that the
chip's flops at the far end of each port are clocked by the same tree, with an
arrival within 60 ps of the block's own flops, and that the CUT's clock gates
see the edge no earlier than the root of the tree. The route outside the block
may take 40% of the cycle for the APB, safety-manager and reset ports and 60%
for the chain, scan-enable, clock-gate, test-mux and channel ports. A
receiving flop may need up to 10 ps of hold near the block and 30 ps in the
CUT, clock-gate insertion included, and a driving flop's output changes no
earlier than 20 ps after its edge.

Idle values
~~~~~~~~~~~

Outside a session (``bist_active`` low) the block drives ``scan_en``,
``cut_clk_en`` and ``bist_active`` low. ``chain_si`` is defined only in
shift-pulse cycles, and its value in any other cycle is unspecified. The chip's
test muxes select the functional path whenever ``bist_active`` is low.

Reset
~~~~~

``rst_n`` is synchronous and the block has one clock domain, so a reset always
resets the whole block. The reset takes effect at the end of the first cycle in
which ``rst_n`` is low. From the next cycle until ``rst_n`` rises, ``pready``,
``pslverr``, ``scan_en``, ``cut_clk_en``, ``bist_active``, ``done``, ``pass``,
``fail``, ``irq`` and ``chan_out`` are low and ``prdata`` is zero. ``sm_start``,
``sm_abort`` and APB transfers are ignored in every cycle in which ``rst_n`` is
low. Every register takes its reset value. The cycle after ``rst_n`` rises is a
normal cycle, so an APB setup phase or an ``sm_start`` pulse in that cycle is
served. An ``sm_start`` or ``sm_abort`` that is high in that cycle is a request
there, whatever it was during the reset. An APB access whose setup cycle falls
in reset is never completed, so the APB master (the TAP bridge) must be reset
together with ``rst_n``.

A reset during a session ends it at once, with no result on the ports and no
status, so an ``sm_start`` whose ``done`` has not risen by then is never
answered. The safety manager must therefore see ``rst_n``, or be reset with it,
and take a reset after its ``sm_start`` as a failed self-test.

APB port
--------

The port is an APB4 slave with a fixed single wait state. An access has a
setup cycle (``psel`` high, ``penable`` low), a first access cycle
(``penable`` high, ``pready`` low) and a completion cycle (``pready`` high).
``pslverr`` is valid in the completion cycle. This page calls the first access
cycle the access's *decision cycle*: a write takes effect at the end of its
decision cycle, and a read returns the value that the register holds during
its decision cycle.

A setup cycle in the decision cycle of an access, or in a wait state of a
mask-table access, breaks the APB protocol. The block ignores it: the open
access completes as it was addressed, with one completion cycle, and the
transfer that the setup cycle began is not performed.

An access is refused with ``pslverr`` high, and a refused write changes
nothing, in these cases:

* the address is not in the register map;
* a write to ``CTRL``, a shadowed register, a seed register or the mask table
  while ``LOCK`` is set (``IRQ_STATUS`` and ``IRQ_ENABLE`` stay writable);
* a write to a seed register while the block is busy (see Starting a session).

A write to a read-only register is ignored without an error. A read of a
write-only field returns zero. ``pstrb`` selects the bytes written, and bytes
with a low strobe keep their value. ``pstrb`` is ignored on reads.

Registers
---------

All registers are 32 bits wide at word addresses. Bits not listed read zero and
ignore writes. A field bit that the build does not implement (a domain, group
or seed bit at or beyond the build's count or width) reads zero and ignores
writes. Access types: RO read only, RW read and write, W1 write one to act
(reads zero), W1S write one to set (cleared only by reset), W1C write one to
clear.

Register map
~~~~~~~~~~~~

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
     - 0x524C_4231
     - block identifier
   * - 0x004
     - ``BUILD0``
     - RO
     - build
     - ``NUM_CHAINS`` [15:0], ``MAX_CHAIN_LENGTH`` [31:16]
   * - 0x008
     - ``BUILD1``
     - RO
     - build
     - ``NUM_CHANNELS`` [5:0], ``PRPG_WIDTH`` [14:8], ``MISR_WIDTH`` [22:16],
       ``DECOMP_WIDTH`` [30:24]
   * - 0x00C
     - ``BUILD2``
     - RO
     - build
     - ``NUM_DOMAINS`` [3:0], ``NUM_GROUPS`` [13:8], ``SEED_ENTRIES`` [20:16],
       ``MASK_ENTRIES`` [30:24]
   * - 0x010
     - ``BUILD3``
     - RO
     - build
     - ``LONGEST_CHAIN`` [15:0], ``TREE_STAGES`` [19:16]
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
     - session status, see below
   * - 0x028
     - ``CFG_ERROR``
     - RO
     - 0
     - causes of the last refused start, see below
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt events, see below
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x040
     - ``SESSION_CFG``
     - RW, shadowed
     - 0
     - ``MODE`` [0], ``PRPG_POLY`` [5:4], ``MISR_POLY`` [7:6],
       ``RESEED_EN`` [8], ``MASK_EN`` [9], ``SHIFT_DIV`` [18:16]
   * - 0x044
     - ``CAPTURE_CFG``
     - RW, shadowed
     - 0
     - ``SETTLE`` [7:0], ``DOMAIN_EN`` [15:8], ``PULSES`` [17:16],
       ``STAGGER`` [20], ``GAP`` [27:24]
   * - 0x048
     - ``SHIFT_LENGTH``
     - RW, shadowed
     - 0
     - ``L`` [12:0]
   * - 0x04C
     - ``PATTERN_COUNT``
     - RW, shadowed
     - 0
     - ``P`` [24:0]
   * - 0x050
     - ``RESEED_INTERVAL``
     - RW, shadowed
     - 0
     - patterns per seed interval [23:0]
   * - 0x054
     - ``SEED_COUNT``
     - RW, shadowed
     - 0
     - seed entries used with reseeding [4:0]
   * - 0x058
     - ``MASK_INTERVAL``
     - RW, shadowed
     - 0
     - patterns per mask interval [23:0]
   * - 0x05C
     - ``MASK_COUNT``
     - RW, shadowed
     - 0
     - mask entries used [6:0]
   * - 0x060
     - ``WARMUP``
     - RW, shadowed
     - 0
     - warm-up steps in deterministic mode [6:0]
   * - 0x064
     - ``HISTORY_CFG``
     - RW, shadowed
     - 0
     - history interval exponent ``K`` [4:0], ``HIST_EN`` [8]
   * - 0x070
     - ``WEIGHT0``
     - RW, shadowed
     - 0
     - 2-bit weight code of groups 0 to 15, group *g* at [2g+1:2g]
   * - 0x074
     - ``WEIGHT1``
     - RW, shadowed
     - 0
     - weight codes of groups 16 to 31, group *g* at [2(g-16)+1:2(g-16)]
   * - 0x078
     - ``LOW_TOGGLE``
     - RW, shadowed
     - 0
     - low-toggle enable of group *g* at bit *g*
   * - 0x080
     - ``GOLDEN_LO``
     - RW, shadowed
     - 0
     - golden signature bits 31:0
   * - 0x084
     - ``GOLDEN_HI``
     - RW, shadowed
     - 0
     - golden signature bits 63:32
   * - 0x088
     - ``SIG_LO``
     - RO
     - 0
     - live MISR bits 31:0; a read captures the whole MISR
   * - 0x08C
     - ``SIG_HI``
     - RO
     - 0
     - MISR bits 63:32 as captured by the last ``SIG_LO`` read
   * - 0x090
     - ``HIST_COUNT``
     - RO
     - 0
     - signature history entries written in this session [6:0]
   * - 0x100 + 8\ *e*
     - ``SEED_LO[e]``
     - RW
     - see Seed table
     - seed entry *e* bits 31:0, *e* < ``SEED_ENTRIES``
   * - 0x104 + 8\ *e*
     - ``SEED_HI[e]``
     - RW
     - see Seed table
     - seed entry *e* bits 63:32
   * - 0x1000 + 8\ *h*
     - ``HIST_LO[h]``
     - RO
     - not reset
     - history entry *h* < 64, bits 31:0
   * - 0x1004 + 8\ *h*
     - ``HIST_HI[h]``
     - RO
     - not reset
     - history entry *h*, bits 63:32
   * - 0x4000 + 0x100\ *m* + 4\ *w*
     - ``MASK[m][w]``
     - RW
     - not reset
     - mask entry *m* < ``MASK_ENTRIES``, chains 32\ *w* to 32\ *w* + 31,
       *w* < ``ceil(NUM_CHAINS / 32)``

Fields of a shadowed register are written to a staging copy. The session uses a
shadow copy that is loaded from the staging copy when a start is accepted
(see Starting a session). A read returns the staging copy.

``SIG_LO`` and ``SIG_HI`` are zero after reset. A read of ``SIG_LO`` returns
bits 31:0 of the MISR as it is during the read's decision cycle and
stores bits 63:32 of that same value, which a later ``SIG_HI`` read returns. The
pair is therefore coherent while a session runs. Bits at or above
``MISR_WIDTH`` read zero.

Session configuration fields
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - Valid values
   * - ``MODE``
     - 0 LBIST, 1 deterministic top-up
     - 0 or 1; only 0 with ``sm_start``
   * - ``PRPG_POLY``
     - polynomial index for the PRPG
     - 0 to 3
   * - ``MISR_POLY``
     - polynomial index for the MISR
     - 0 to 3
   * - ``RESEED_EN``
     - reseed per interval
     - 0, 1
   * - ``MASK_EN``
     - per-chain masking from the mask table
     - 0, 1
   * - ``SHIFT_DIV``
     - shift rate divider, ``N = SHIFT_DIV + 1`` cycles per shift pulse
     - 0 to 7
   * - ``SETTLE``
     - scan-enable settle cycles before the first capture pulse
     - 1 to 255
   * - ``DOMAIN_EN``
     - domains that capture, bit *d* for domain *d*
     - at least one implemented domain
   * - ``PULSES``
     - capture pulses per domain, ``PCAP = PULSES + 1``
     - 0 to 3
   * - ``STAGGER``
     - 0 simultaneous, 1 staggered domains
     - 0, 1
   * - ``GAP``
     - cycles between staggered domains
     - 0 to 15
   * - ``L``
     - shift length, pulses per shift phase
     - ``LONGEST_CHAIN`` to ``MAX_CHAIN_LENGTH``
   * - ``P``
     - patterns per session
     - 1 to 2\ :sup:`24`
   * - ``RESEED_INTERVAL``
     - patterns per seed interval, ``RI``
     - 1 or more when ``RESEED_EN`` is set
   * - ``SEED_COUNT``
     - seed entries cycled through, ``SC``
     - 1 to ``SEED_ENTRIES`` when ``RESEED_EN`` is set
   * - ``MASK_INTERVAL``
     - patterns per mask interval, ``MI``
     - 1 or more when ``MASK_EN`` is set
   * - ``MASK_COUNT``
     - mask entries cycled through, ``MC``
     - 1 to ``MASK_ENTRIES`` when ``MASK_EN`` is set
   * - ``WARMUP``
     - warm-up steps per pattern in deterministic mode, ``W``
     - 0 to ``DECOMP_WIDTH``, and (``W`` - 1)·\ ``N`` at most ``SETTLE`` + ``C``
   * - weight code
     - 0 plain (probability 0.5), 1 AND (0.25), 2 OR (0.75)
     - 0 to 2 for every implemented group
   * - ``LOW_TOGGLE``
     - group may be held during shift
     - any
   * - ``GOLDEN``
     - expected final signature. Every bit written is kept, and bits at or
       above ``MISR_WIDTH`` are not compared.
     - any

The shift length must cover the longest chain. A shorter shift length would
leave the far cells of long chains unloaded, so an X captured there would
survive into the next capture and could reach an unmasked chain through the
CUT's logic. The start check therefore refuses ``L`` below ``LONGEST_CHAIN``.

``K`` and ``HIST_EN`` control the signature history (see Signature history).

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
     - ``SIG_MATCH``
     - the final MISR of the last completed session equalled the golden
       signature
   * - 8
     - ``SM_MISSED``
     - an ``sm_start`` was ignored because the block was busy with this
       session
   * - 9
     - ``ZERO_GUARD``
     - the zero guard fired during this session
   * - 10
     - ``HIST_FULL``
     - all 64 history entries of this session are written

``ABORTED``, ``CFG_ERR``, ``SM_SESSION``, ``SIG_MATCH``, ``SM_MISSED``,
``ZERO_GUARD`` and ``HIST_FULL`` are cleared from cycle *R* + 2 of a start that wins
arbitration, and then describe that start and its session.

CFG_ERROR
~~~~~~~~~

Each bit is a cause of the last refused start. All causes that apply are set.
The register is cleared from cycle *R* + 2 of a start that wins arbitration.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - ``L`` is below ``LONGEST_CHAIN`` or above ``MAX_CHAIN_LENGTH``
   * - 1
     - ``P`` is 0 or above 2\ :sup:`24`
   * - 2
     - ``SETTLE`` is 0
   * - 3
     - no implemented domain is enabled in ``DOMAIN_EN``
   * - 4
     - ``RESEED_EN`` is set, and ``RESEED_INTERVAL`` is 0 or ``SEED_COUNT`` is
       0 or above ``SEED_ENTRIES``
   * - 5
     - a seed entry in use is zero in the bits the mode uses (the low
       ``PRPG_WIDTH`` bits in LBIST mode, all ``DECOMP_WIDTH`` bits in
       deterministic mode); the entries in use are entry 0, or entries 0 to
       ``SC`` - 1 when ``RESEED_EN`` is set and ``SEED_COUNT`` is valid
   * - 6
     - an implemented group has weight code 3
   * - 7
     - ``MODE`` is 1 and the start came from ``sm_start``
   * - 8
     - ``MASK_EN`` is set, and ``MASK_INTERVAL`` is 0 or ``MASK_COUNT`` is 0
       or above ``MASK_ENTRIES``
   * - 9
     - ``MODE`` is 1, and ``WARMUP`` is above ``DECOMP_WIDTH`` or
       (``WARMUP`` - 1)·\ ``N`` is above ``SETTLE`` + ``C``, where ``C`` is 0
       when ``STAGGER`` is set and no implemented domain is enabled. ``WARMUP``
       is ignored in LBIST mode.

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
     - ``ZERO_GUARD``: the zero guard fired
   * - 6
     - ``HIST_FULL``: the last history entry was written

An event sets its bit in the cycle in which the matching port or ``STATUS``
change becomes visible. ``START_IGNORED`` sets in cycle *R* + 2 of the ignored
request. A W1C write clears the bits written with one at the end of its
decision cycle. When a W1C write's decision cycle is the cycle before an event
sets the same bit, both act on the same clock edge and the event wins, so the
bit stays set. ``irq`` is high in cycle *t* + 1 exactly when
``IRQ_STATUS & IRQ_ENABLE`` is nonzero in cycle *t*.

Seed table
~~~~~~~~~~

The table has ``SEED_ENTRIES`` entries of ``DECOMP_WIDTH`` bits. Entry *e*
resets to ``0x0123_4567_89AB_CDEF`` XOR ``{4{16'(e)}}`` (four copies of *e* in
16-bit lanes), so every entry is nonzero and distinct in every width from 16
to 64 bits. Every write is accepted while the block is idle and unlocked,
whatever value it leaves in the entry, so an entry can be written in either
word order. A zero entry is caught by the start check.

Signature history
~~~~~~~~~~~~~~~~~

With ``HIST_EN`` set, the block keeps snapshots of the MISR for diagnosis. The
snapshot of pattern *p* is due when *p* + 1 is a multiple of 2\ :sup:`K`, and
it is the MISR value that includes the whole unload of the response to pattern
*p*, as the MISR holds it in cycle *T*\ :sub:`p+1` + ``D``. It is written into
entry ``HIST_COUNT`` at the end of that cycle, and ``HIST_COUNT`` counts up
at the same edge. The first 64 snapshots are kept. When entry 63 is written,
``STATUS.HIST_FULL`` and ``IRQ_STATUS.HIST_FULL`` are set, and later snapshots
are dropped.

``HIST_COUNT`` and ``HIST_FULL`` are cleared from cycle *R* + 2 of a start that
wins arbitration, like the other session flags. The entries are not cleared:
entries at or above ``HIST_COUNT`` hold values of an earlier session, or any
value after reset. A read of an entry whose decision cycle is the cycle in
which a snapshot writes that entry returns the old contents. ``HIST_HI`` reads
zero when ``MISR_WIDTH`` is 32 or less. The table keeps its snapshots after an
abort and after the session ends, until the next start writes over them. A
snapshot due in cycle *Q* + 1 of an abort or earlier is written, and a later one
is dropped.

Sessions
--------

A session of ``P`` patterns has ``P + 1`` shift phases and ``P`` capture
windows, in the order S0, C0, S1, C1, ..., C(P-1), SP. Shift phase S\ *p* loads
pattern *p* and unloads the response to pattern *p* - 1. S0's unload is
discarded, and SP loads a pattern that is never captured. The MISR is zero
when the session begins and takes the unloads of S1 to SP only, so nothing the
CUT held before the session enters the signature.

Starting a session
~~~~~~~~~~~~~~~~~~

A start request comes from a write of one to ``CTRL.START`` or from a rising
edge of ``sm_start``. Its request cycle *R* is the write's decision cycle, or
the cycle in which ``sm_start`` is high at the port after a cycle in which it
was low, so a pulse held for several cycles is one request. Requests are
arbitrated in cycle *R* + 1, with this priority: abort first, then
``sm_start``, then the APB start. A start that loses to ``sm_start``, or to an abort that acts on a busy
block, in the same cycle is ignored. An abort that finds the block idle does
nothing and does not stop a start in the same cycle.

The block is *busy* from cycle *R* + 2 of a start that wins arbitration until
the cycle before ``done`` rises, or until cycle *Q* + 1 of an abort (below). A
start arbitrated while the block is busy is ignored. An ignored start sets
``IRQ_STATUS.START_IGNORED`` and starts nothing. An ``sm_start`` ignored because
the block is busy, one that loses to an abort in the same cycle included, also
sets ``STATUS.SM_MISSED`` in cycle *R* + 2 of that request. The running session
then ends with ``fail`` on the ports whatever its signature, because the safety
manager cannot tell the running session from its own, and an abort ends it with
``done`` and ``fail`` (Aborting a session). ``STATUS.SIG_MATCH`` keeps the true
comparison.

When a start wins arbitration, ``done``, ``pass`` and ``fail`` are low from
cycle *R* + 2, and so are ``CFG_ERROR`` and the ``STATUS`` flags ``ABORTED``,
``CFG_ERR``, ``SIG_MATCH``, ``SM_MISSED`` and ``ZERO_GUARD``. ``SM_SESSION``
shows the source of the start from *R* + 2. A result on the ports therefore
always belongs to the start that most recently won, and the safety manager takes
its result from the first rise of ``done`` in cycle *R* + 2 or later. A ``done``
that rises in *R* + 1 belongs to the session before.

At the end of cycle *R* + 1 the shadow registers are loaded from the staging
registers. A staging write whose decision cycle is *R* or earlier is part of the
session. A later one is kept for the next session. A seed or mask-table write
whose decision cycle is *R* + 1 or earlier is used, and such a write during the
busy window is refused with ``pslverr``.

The configuration is checked in cycle *R* + 2 against the rules of
``CFG_ERROR``. With ``sm_start`` a deterministic configuration is always
refused. Then, in cycle *B* = *R* + 4:

* if the start is accepted, ``bist_active`` rises, the MISR and ``chan_out``
  are zero, and ``scan_en`` rises for every domain;
* if it is refused, ``done`` and ``fail`` rise, ``STATUS.CFG_ERR`` and
  ``CFG_ERROR`` show the causes, and ``IRQ_STATUS.DONE``, ``FAIL`` and
  ``CFG_ERR`` are set. Nothing else happens.

The MISR, and with it ``SIG_LO``, keeps its value from before the start until
*B* - 1 of an accepted start, and after a refused one that no abort acts on.

An ``sm_start`` ignored as busy from cycle *R* + 2 until the session ends
counts against that session.

Shift phases
~~~~~~~~~~~~

``N`` is ``SHIFT_DIV + 1``. A shift phase is ``L`` shift pulses, ``N`` cycles
apart. In a shift pulse, ``cut_clk_en`` is high for every domain and
``scan_en`` is high for every domain. Every chain shifts on every shift pulse,
whatever ``DOMAIN_EN`` says.

The first pulse of S0 is in cycle *F*\ :sub:`0` = *B* + ``N`` + 3. The pulses of
S\ *p* are in cycles *F*\ :sub:`p` + *k*\ ·\ ``N`` for *k* = 0 to ``L`` - 1, and
its last pulse is in *T*\ :sub:`p` = *F*\ :sub:`p` + (``L`` - 1)·\ ``N``.

A chain shorter than ``L`` receives leading pad bits that fall through it, and
the last cycles of its unload carry those pad bits. They are deterministic and
are compacted like any other bit.

Capture windows
~~~~~~~~~~~~~~~

After the last pulse of S\ *p*, for *p* < ``P``:

* ``scan_en[d]`` of every enabled domain is low in cycles *T*\ :sub:`p` + 1 to
  *T*\ :sub:`p` + ``SETTLE`` + ``C`` and high again from *T*\ :sub:`p` +
  ``SETTLE`` + ``C`` + 1. Domains that are not enabled keep ``scan_en`` high and
  get no capture pulse.
* The window starts at *W*\ :sub:`p` = *T*\ :sub:`p` + ``SETTLE`` + 1 and lasts
  ``C`` cycles.
* With ``STAGGER`` = 0 every enabled domain pulses in cycles *W*\ :sub:`p` to
  *W*\ :sub:`p` + ``PCAP`` - 1, and ``C = PCAP``.
* With ``STAGGER`` = 1, let the enabled domains in ascending order be
  *d*\ :sub:`0` ... *d*\ :sub:`E-1`. Domain *d*\ :sub:`j` pulses in cycles
  *W*\ :sub:`p` + *j*\ ·(``PCAP`` + ``GAP``) to that plus ``PCAP`` - 1, and
  ``C = E·PCAP + (E - 1)·GAP``.
* The next shift phase starts at *F*\ :sub:`p+1` = *T*\ :sub:`p` + ``SETTLE`` +
  ``C`` + ``N`` + 4.

The fixed margin from the rise of ``scan_en`` to the next shift pulse is
``N + 3`` cycles. The per-pattern period is therefore exactly

   *F*\ :sub:`p+1` - *F*\ :sub:`p` = ``L``·``N`` + ``SETTLE`` + ``C`` + 4,

which is the overhead limit of the requirements. ``cut_clk_en`` is high only in
shift pulses and capture pulses, and never with ``scan_en`` low outside a
capture window.

Session end
~~~~~~~~~~~

After the last pulse of SP, ``scan_en`` is low for every domain from
*T*\ :sub:`P` + 1. In cycle *E* = *T*\ :sub:`P` + ``D`` + 2, ``done`` rises,
``bist_active`` falls, and ``pass`` or ``fail`` is set. ``pass`` is high when
the final MISR equals the low ``MISR_WIDTH`` bits of the shadowed golden
signature and no ``sm_start`` was missed, and ``fail`` is high otherwise.
``IRQ_STATUS.DONE``, and ``FAIL`` with ``fail``, are set in cycle *E*.
``done``, ``pass`` and ``fail`` hold until cycle *R* + 2 of the next start that
wins arbitration.

Aborting a session
~~~~~~~~~~~~~~~~~~

An abort request comes from a write of one to ``CTRL.ABORT`` or a pulse on
``sm_abort``. Its request cycle *Q* is defined like *R*, so a pulse held for
several cycles is one request, and it is arbitrated in cycle *Q* + 1. An abort while the block is not busy does nothing. An abort that
is arbitrated while the block is busy ends the session:

* ``scan_en``, ``cut_clk_en``, ``chain_si``, ``chan_out`` and ``bist_active``
  follow the session schedule up to and including cycle *Q* + 2;
* from cycle *Q* + 3, ``scan_en``, ``cut_clk_en``, ``bist_active`` and
  ``chan_out`` are low, and every unit is idle;
* ``STATUS.ABORTED`` and ``IRQ_STATUS.ABORT`` are set from cycle *Q* + 2, the
  cycle in which ``STATUS.BUSY`` falls;
* ``done``, ``pass`` and ``fail`` stay low, unless the session carries a claim
  of the safety manager: its start came from ``sm_start``, or ``SM_MISSED`` is
  set in cycle *Q* + 2. Such a session ends with ``done`` and ``fail`` rising
  in cycle *Q* + 2, and ``IRQ_STATUS.DONE`` and ``FAIL`` are set in that
  cycle, so every ``sm_start`` is answered by a ``done`` unless ``rst_n``
  ends the session (Reset);
* a start arbitrated in cycle *Q* + 2 or later is served normally.

If the session would have ended in cycle *Q* + 2, the abort still acts:
``bist_active`` falls in *Q* + 2, ``STATUS.SIG_MATCH`` is not updated, and
``done`` rises only with a claim, and then with ``fail``. An abort arbitrated in
cycle *R* + 3 of a refused start (*B* = *Q* + 2) still sets ``CFG_ERROR``,
``STATUS.CFG_ERR`` and ``IRQ_STATUS.CFG_ERR`` in *B*, and ``done`` and ``fail``
rise in *B* only with a claim. One arbitrated in *R* + 2 (*B* = *Q* + 3) sets
none of them. A start and an abort arbitrated in the same
cycle while the block is busy: the abort acts and the start is ignored, and an
``sm_start`` ignored this way sets ``SM_MISSED``, so ``done`` and ``fail`` rise
in *Q* + 2. The MISR and ``SIG_LO`` are unspecified after an abort until the
next start.

A restarted session with the same configuration gives a bit-identical
signature, because every cell of every chain is loaded in S0 and the MISR takes
nothing before S1.

Pattern generation
------------------

Polynomials
~~~~~~~~~~~

The polynomial table holds four primitive polynomials for every degree from 16
to 64, given as feedback masks in ``rtl/rlb_poly_table.svh`` (bit *j* is the
*x*\ :sup:`j` term, below the degree). ``poly(n, s)`` is entry *s* of degree
*n*.

A Galois step of an *n*-bit register *x* with mask *c* is

   step(*x*) = ((*x* << 1) mod 2\ :sup:`n`) XOR (*x*\ [*n* - 1] ? *c* : 0).

PRPG in LBIST mode
~~~~~~~~~~~~~~~~~~

The PRPG is a ``PRPG_WIDTH``-bit register *x* that takes one Galois step with
``poly(PRPG_WIDTH, PRPG_POLY)`` after every shift pulse. Before the first pulse
of S\ *p* it is loaded, taking the low ``PRPG_WIDTH`` bits of a seed entry,
when *p* = 0 (entry 0), or when ``RESEED_EN`` is set and *p* mod ``RI`` = 0
(entry (*p* / ``RI``) mod ``SC``). This rule also applies to SP. Otherwise it
carries on from the state after the previous phase. Pulse *k* of S\ *p* uses the
state *x* before that pulse's step.

The zero guard checks every load and every step. If the register would become
zero, it is loaded with 1 instead, and ``STATUS.ZERO_GUARD`` and
``IRQ_STATUS.ZERO_GUARD`` are set. With a primitive polynomial and the start
check on seeds, this cannot happen in LBIST mode.

Phase shifter
~~~~~~~~~~~~~

The LBIST phase shifter has ``ROWS = 2·NUM_CHAINS`` rows over the
``W = PRPG_WIDTH`` stages. Row 2\ *i* is chain *i*'s data output *a*\ :sub:`i`
and row 2\ *i* + 1 is its weighting output *b*\ :sub:`i`. Each output is the
XOR of the PRPG stages where its row has a one. Row *r* is built as follows.

#. Every row has ``K = 7`` taps. The build stops at elaboration when
   ``C(W-1, 6)`` is below ``ROWS``, which cannot happen in the supported
   range.
#. ``NP = C(W-1, K-1)`` and the pattern index is
   ``idx = floor(r·NP / ROWS)``.
#. ``idx`` is unranked in the combinatorial number system into
   ``x[K-1] > ... > x[1] >= 0`` with ``idx = sum C(x[j], j)``: for *j* from
   ``K-1`` down to 1, ``x[j]`` is the largest value with ``C(x[j], j)`` at most
   the remainder, which then drops by ``C(x[j], j)``.
#. The gap set is ``{0} ∪ {x[j] + 1}``, whose largest element ``top`` is
   ``x[K-1] + 1``.
#. The offset is ``o = r mod (W - top)``, and row *r* has ones at the gap set
   plus ``o``.

Distinct indices give distinct gap sets, so the rows are distinct, and no row
equals another moved along the register without passing stage 0. A row that
passes stage 0 picks up feedback taps, so two chains can still carry the same
sequence a few shifts apart. The table is therefore checked, for every
polynomial of the shipped builds, for chains whose sequences repeat each other
within ``MAX_CHAIN_LENGTH`` shifts. Where ``ROWS·MAX_CHAIN_LENGTH`` exceeds
the PRPG period (2\ :sup:`W` - 1), no table can keep all chains that far
apart. The elaboration check confirms that the indices strictly increase,
which holds exactly when ``NP`` is at least ``ROWS``.

Weighting and low-toggle fill
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bit offered to chain *i* is *a*\ :sub:`i` for weight code 0,
*a*\ :sub:`i` AND *b*\ :sub:`i` for code 1, and *a*\ :sub:`i` OR *b*\ :sub:`i`
for code 2, by the code of the chain's group.

A 32-bit hold-select register *h* is set to ``0x9E37_79B9`` at every start and
takes one Galois step with mask ``0x0040_0007`` (*x*\ :sup:`32` + *x*\ :sup:`22` +
*x*\ :sup:`2` + *x* + 1) per shift phase, so S\ *p* uses the state after *p*
steps. Group *g* holds in S\ *p* when ``LOW_TOGGLE[g]`` and *h*\ [*g*] are both
set. A held chain receives, on every pulse of the phase, the bit offered to it
on the phase's first pulse. Otherwise it receives the bit offered on that
pulse.

Every chain input of a group with weight code 0 is a linear function of the
seed, whether the group is held or not. Groups with codes 1 and 2 are outside
the linear map by their definition.

Deterministic mode
~~~~~~~~~~~~~~~~~~

Deterministic (top-up) mode loads test cubes that the encoder has turned into
channel data. The ring generator is the full ``DECOMP_WIDTH``-bit register *s*,
stepped with ``poly(DECOMP_WIDTH, PRPG_POLY)``, and the channels are injected
into it on every step:

   step\ :sub:`det`\ (*s*, *v*) = step(*s*) XOR (XOR of *e*\ :sub:`inj(c)` over
   the channels *c* with *v*\ [*c*] = 1),

where *e*\ :sub:`j` is stage *j* alone and channel *c* is injected at stage
``inj(c) = floor((2c + 1)·DECOMP_WIDTH / (2·NUM_CHANNELS))``.

Pattern *p* (including SP) starts from seed entry ``e(p)``, which is
(*p* / ``RI``) mod ``SC`` with ``RESEED_EN`` set and 0 otherwise, with all
``DECOMP_WIDTH`` bits. It then takes ``W + L`` steps, the first ``W`` of which
are warm-up steps:

   *s*\ :sub:`p,0` = seed[e(p)], *s*\ :sub:`p,n` = step\ :sub:`det`\
   (*s*\ :sub:`p,n-1`, *v*\ :sub:`p,n`) for *n* = 1 to ``W + L``.

Pulse *k* of S\ *p* gives chain *i* the parity of *s*\ :sub:`p,W+1+k` AND
row 2\ *i* of the phase-shifter table built as above over ``W = DECOMP_WIDTH``
stages with ``ROWS = 2·NUM_CHAINS``. Weighting and low-toggle fill are off.
The zero guard applies to every load and step as in LBIST mode. Injected
channel bits can drive the ring to zero, and the guard then loads 1. While the
guard does not fire, every chain input is the GF(2) map M·(seed, injected
channel bits). ``STATUS.ZERO_GUARD`` marks a session whose patterns left the
map.

A deterministic session does not start shifting at a fixed cycle, because the
tester cannot know in which cycle the start was accepted. After *B* the block
waits for the sync event, the first cycle *Y* after *B* in which ``chan_in[0]``
is high at the port and was low in the cycle before. Then

   *F*\ :sub:`0` = *Y* + (``W`` + 1)·\ ``N`` + 4,

and every later phase follows the LBIST timeline. Channel bit *v*\ :sub:`p,n`
\ [*c*] is ``chan_in[c]`` as sampled at the port in cycle

   *F*\ :sub:`p` + (*n* - ``W`` - 1)·\ ``N`` - 4,   *n* = 1 to ``W + L``.

``chan_in`` is ignored in every other cycle of the session. The warm-up steps
of pattern *p* + 1 run during the settle time and capture window of pattern
*p*, which is why the start check requires (``W`` - 1)·\ ``N`` to be at most
``SETTLE + C``. The tester delivers ``NUM_CHANNELS·(W + L)`` bits per pattern.

The encoder of the reference model uses

   ``W = ceil(7·DECOMP_WIDTH / (8·NUM_CHANNELS)) - 1``

at every shift length (13 in the small build and 3 in the large build). With
it, random cubes whose care bits number 90% of the delivered channel bits
encode at least 95% of the time (``make encode-rate``).

Response path
-------------

Masking
~~~~~~~

With ``MASK_EN`` clear no chain is masked. With ``MASK_EN`` set, the response
to pattern *p*, unloaded in S(*p* + 1), is masked with mask entry
``m(p) = (p / MI) mod MC``: chain *i* is masked when bit *i* of that entry is
one. A masked chain contributes zero to its channel, whatever it carries, so
an X on it never reaches ``chan_out`` or the MISR. A reseed and a mask change
may fall on the same pattern boundary.

Masking acts on the unloaded bits only. With two or more capture pulses, or
with staggered domains, an X captured in one pulse can travel through the CUT
into other cells before the last pulse of the window. The mask of a pattern
must therefore cover every chain that can capture an X in any pulse of its
window, or the X sources must be bounded in the CUT. The block cannot detect a
pattern that breaks this rule, and such a pattern gives an unpredictable
signature and so a fail.

The mask table is a RAM that is not reset, so you must write every entry that a
session uses. Mask-table accesses take a variable number of wait states, at
most 8. A write while the block is busy or locked is refused with
``pslverr``. An accepted write reaches the RAM at the end of the second cycle
after its decision cycle, while ``pready`` is still low. A reset whose first
low cycle is the cycle right after the decision cycle drops the write, and the
entry keeps its old value. A reset that starts later leaves the write done. A
read while the block is busy is served in a cycle in which the session does not
read the table. Bits at or above ``NUM_CHAINS`` read zero and
ignore writes, and a word *w* at or above ``ceil(NUM_CHAINS / 32)`` is not in
the register map.

Compactor
~~~~~~~~~

For every shift pulse in cycle *t* of S1 to SP, the unloaded bits are the
``chain_so`` values sampled at the end of cycle *t*. Channel *c* is the XOR of
the unloaded bits of every chain *i* with ``i mod NUM_CHANNELS = c``. A masked
chain contributes zero. In cycle *t* +
``D``, ``chan_out`` shows the channel bits of that pulse, and it holds them
until the next such update. ``chan_out`` does not change for S0 pulses.

MISR
~~~~

The MISR is a ``MISR_WIDTH``-bit register *m*, zero from cycle *B* of an
accepted start. For every shift pulse in cycle *t* of S1 to SP it takes, at the
end of cycle *t* + ``D`` - 1,

   *m* ← step(*m*) XOR *v*,

with step() using ``poly(MISR_WIDTH, MISR_POLY)`` and *v*\ [*j*] the XOR of the
channel bits *c* with ``c mod MISR_WIDTH = j``. It does not change in any other
cycle. The MISR therefore holds the value including pulse *t* from cycle
*t* + ``D``, the same cycle in which ``chan_out`` shows it.

Because every unmasked chain feeds exactly one channel and the step is
invertible, an error on one unmasked chain in one shift pulse always changes
the final signature.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - APB start and ``sm_start`` arbitrated in one cycle
     - ``sm_start`` wins, the APB start is ignored
   * - abort and a start arbitrated in one cycle while busy
     - the abort acts, the start is ignored; an ``sm_start`` sets
       ``SM_MISSED``, and ``done`` and ``fail`` rise in *Q* + 2
   * - abort and a start arbitrated in one cycle while idle
     - the abort does nothing, the start is served
   * - ``CTRL`` write with ``START`` and ``ABORT`` both set
     - as an abort and a start in one cycle
   * - ``CTRL`` write with ``START`` and ``LOCK`` both set while unlocked
     - the start is served, then ``LOCK`` is set
   * - start while busy
     - ignored and flagged; an ``sm_start`` also fails the running session,
       whether it ends or is aborted
   * - abort of a session whose start came from ``sm_start``, or with
       ``SM_MISSED`` set
     - ``done`` and ``fail`` rise in *Q* + 2
   * - start arbitrated in cycle *E* - 1 or earlier of a session
     - ignored as busy
   * - start arbitrated in cycle *E* or later
     - served; ``done`` falls in that start's cycle *R* + 2
   * - staging write and a start
     - decision cycle *R* or earlier is used by the session, later is not
   * - seed or mask-table write and a start
     - decision cycle *R* + 1 or earlier is used; during the busy window it is
       refused
   * - ``SIG_LO`` read while the MISR steps
     - returns the value held during the decision cycle
   * - W1C clear whose decision cycle is the cycle before an event sets the
       same ``IRQ_STATUS`` bit
     - the event wins
   * - abort arbitrated in cycle *E* - 1
     - the abort acts; ``done`` stays low, or rises with ``fail`` when the
       session carries a claim of the safety manager
   * - mask-table read by APB and by the session in one cycle
     - the session reads first, the APB read waits
   * - history read and a snapshot write of the same entry in one cycle
     - the read returns the old contents
   * - ``rst_n`` low at any time
     - everything is reset; no transfer is accepted
