Rancocas streaming-scan network interface specification
=======================================================

The streaming-scan network (``rlb_ssn_top``) carries the scan channel data of
several cores over one on-chip bus. The data travels in packets of
``PACKET_BITS`` bits, one packet per shift cycle, packed back to back across
the words of the bus. Every core has a host on the bus. A host takes its slice
of every packet, shifts its core's scan channels once per packet, sequences the
core's capture, and either returns the core's scan-out bits in its slice
(unload mode) or compares them on chip with expected and mask bits carried in
the slice (compare mode). Identical cores in compare mode can share one slice,
so one stream tests all of them at once. The block is usable on its own and
needs neither the LBIST controller nor the SRAM BIST engine. This page
specifies what you see at its ports and registers. The reference model and the
testbench are written against it.

Everything is synchronous to one clock, ``clk``. "In cycle *t*" means the value
seen between rising edge *t* and edge *t* + 1. A register that "is set at the
end of cycle *t*" shows its new value in cycle *t* + 1.

Parameters
----------

Per-host values are 8-bit lanes of 128-bit parameters: host *h* owns bits
[8\ *h* + 7 : 8\ *h*], and lanes at or above ``NUM_HOSTS`` are ignored.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Supported range
   * - ``BUS_WIDTH``
     - bits per bus word, ``BW``
     - 8 to 64, any value
   * - ``NUM_HOSTS``
     - hosts on the bus
     - 1 to 16
   * - ``HOST_IN_LANES``
     - channel lanes into host *h*'s core, ``IN_LANES``
     - 1 to 32
   * - ``HOST_OUT_LANES``
     - channel lanes out of host *h*'s core, ``OUT_LANES``
     - 1 to 32
   * - ``HOP_STAGES``
     - repeater stages after host *h*, ``HOP``
     - 0 to 2
   * - ``MAX_PACKET_BITS``
     - largest packet
     - ``BW`` to 4,096

The file lists ``rtl/ssn/rlb_ssn_soc.f`` and ``rtl/ssn/rlb_ssn_small.f`` set
the two shipped builds.

.. list-table::
   :header-rows: 1

   * - Build
     - ``BW``
     - Hosts
     - Lanes in/out per host
     - ``HOP`` per host
     - ``MAX_PACKET_BITS``
   * - SoC
     - 32
     - 4
     - 16/16, 16/16, 8/8, 4/4
     - 1, 0, 1, 0
     - 1,024
   * - Small
     - 16
     - 2
     - 4/4, 4/4
     - 0, 0
     - 256

Derived constants:

* ``IN_WIDTH`` and ``OUT_WIDTH`` are the largest ``IN_LANES`` and
  ``OUT_LANES`` of the build.
* Host *h* sees the bus ``D(h) = 1 + sum over g < h of (4 + HOP(g))`` cycles
  after the network input.
* ``NETWORK_LATENCY`` is ``D(NUM_HOSTS)``, that is 1 + 4 · ``NUM_HOSTS`` +
  the sum of all ``HOP``. It is 19 in the SoC build and 9 in the small build.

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
   * - ``ssn_in_data``
     - in, ``BW``
     - bus word from the pads or an on-chip source
   * - ``ssn_in_valid``
     - in
     - ``ssn_in_data`` carries a word in this cycle
   * - ``ssn_out_data``
     - out, ``BW``
     - bus word to the pads or the next network, defined while
       ``ssn_out_valid`` is high
   * - ``ssn_out_valid``
     - out
     - ``ssn_out_data`` carries a word in this cycle
   * - ``chan_in``
     - out, ``NUM_HOSTS`` × ``IN_WIDTH``
     - scan-in channels, host *h* in bits [``IN_WIDTH``\ ·\ *h* + ``IN_WIDTH``
       − 1 : ``IN_WIDTH``\ ·\ *h*]
   * - ``scan_en``
     - out, ``NUM_HOSTS``
     - scan enable of host *h*'s core at bit *h*
   * - ``shift_en``
     - out, ``NUM_HOSTS``
     - shift clock enable of host *h*'s core at bit *h*
   * - ``capture_en``
     - out, ``NUM_HOSTS``
     - capture clock enable of host *h*'s core at bit *h*
   * - ``chan_out``
     - in, ``NUM_HOSTS`` × ``OUT_WIDTH``
     - scan-out channels, host *h* in bits [``OUT_WIDTH``\ ·\ *h* +
       ``OUT_WIDTH`` − 1 : ``OUT_WIDTH``\ ·\ *h*]
   * - ``ssn_active``
     - out
     - high while the hosts take their slices (see Starting a session)
   * - ``done``, ``pass``, ``fail``
     - out
     - session result, held until the next start is accepted
   * - ``irq``
     - out
     - level interrupt

Bits of a ``chan_in`` group at or above the host's ``IN_LANES`` are driven low,
and bits of a ``chan_out`` group at or above its ``OUT_LANES`` are ignored.

Core-side contract
~~~~~~~~~~~~~~~~~~

``shift_en`` and ``capture_en`` are enables for the core's own clock gates. A
pulse in cycle *t* clocks the core at the end of cycle *t*. In a shift cycle
every scan chain behind lane *i* takes ``chan_in`` lane *i* and the host samples
``chan_out`` lane *i*, which is therefore the chain's output before that shift.
``chan_in`` changes only in a cycle in which ``shift_en`` is high, in cycle *B*
of a session, when it is cleared, and at reset, so it holds its value between
shifts. Every chain must be at most ``SHIFT_LENGTH`` flops long, so that the
first load flushes what the chains held before the session. ``scan_en`` selects the shift path while it is high.
The host keeps ``shift_en`` low while ``scan_en`` is low and for ``SETTLE``
cycles from the first cycle in which ``scan_en`` is high again, and keeps
``capture_en`` low while ``scan_en`` is high.

Port timing
~~~~~~~~~~~

The block is timed on the assumption that the flops at the far end of each
port are clocked by the same tree, with an arrival within 60 ps of the block's
own flops, and that the cores' clock gates, which ``shift_en`` and
``capture_en`` drive, see the edge no earlier than the root of their tree and
up to 360 ps before its leaves. The route outside the block may take 40% of
the cycle for the APB, reset and result ports and 60% for the bus and the
core-side ports. A receiving flop may need up to 10 ps of hold, and a driving
flop's output changes no earlier than 20 ps after its edge.

Reset
-----

``rst_n`` is synchronous and takes effect at the end of the first cycle *r* in
which it is low. From cycle *r* + 1 until ``rst_n`` rises:

* ``pready``, ``pslverr``, ``ssn_out_valid``, ``scan_en``, ``shift_en``,
  ``capture_en``, ``ssn_active``, ``done``, ``pass``, ``fail`` and ``irq`` are
  low, and ``prdata`` and ``chan_in`` are zero;
* no APB access is served and no bus word is taken, so ``ssn_out_valid`` stays
  low for ``NETWORK_LATENCY`` cycles after the reset ends.

Every register returns to its reset value, and a session in progress ends at
once, with no drain and no result. Outputs driven in cycle *r* itself come from
the flops of cycle *r* − 1, so ``pready`` and ``ssn_out_valid`` can still be
high in cycle *r*. A transfer that completes in cycle *r* is lost: an APB write
whose decision or completion cycle is *r* leaves nothing behind, and a bus word
in flight in cycle *r*, or on ``ssn_in`` in cycle *r*, never reaches
``ssn_out``. The APB master must be reset together with ``rst_n``.

``rst_n`` acts directly on the flops and is not delayed. The first cycle in
which ``rst_n`` is high again is a normal cycle: an APB setup phase in it is
served and a bus word on ``ssn_in`` in it is taken.

APB port
--------

The port is an APB4 slave with a fixed single wait state, with the conventions
of the LBIST block. An access has a setup cycle (``psel`` high, ``penable``
low), a first access cycle (``penable`` high, ``pready`` low) and a completion
cycle (``pready`` high). ``pslverr`` is valid in the completion cycle. The first
access cycle is the access's *decision cycle*: a write takes effect at the end
of it, and a read returns the value that the register holds during it. A setup
cycle in the decision cycle of an open access breaks the protocol and is
ignored, and the open access completes as addressed, with the write data and
strobes of its own setup cycle. In the completion cycle that follows, the
master can drive either the ignored request or the open access's own.

An access is refused with ``pslverr`` high, and a refused write changes
nothing, in these cases:

* the address is not in the register map, which includes every per-host
  register of a host at or above ``NUM_HOSTS``;
* a write to a configuration register (``PACKET_BITS``, ``SHIFT_LENGTH``,
  ``CAPTURE_PACKETS``, ``PATTERNS``, ``CAPTURE``, ``HOST_CFG`` or
  ``HOST_OFFSET``) while ``STATUS.BUSY`` is high.

Each condition is evaluated in the access's decision cycle. A write to a
read-only register is ignored without an error. ``pstrb`` selects the bytes
written, and bytes with a low strobe keep their value. It is ignored on reads.

Registers
---------

All registers are 32 bits wide at word addresses. Bits not listed read zero and
ignore writes. Access types: RO read only, RW read and write, W1 write one to
act (reads zero), W1C write one to clear.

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
     - 0x524C_5353
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - ``BUS_WIDTH`` [6:0], ``NUM_HOSTS`` [12:8], ``MAX_PACKET_BITS`` [28:16]
   * - 0x008
     - ``LATENCY``
     - RO
     - build
     - ``NETWORK_LATENCY`` [7:0]
   * - 0x020
     - ``CTRL``
     - W1
     - 0
     - ``START`` [0], ``ABORT`` [1]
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
   * - 0x02C
     - ``PROGRESS``
     - RO
     - 0
     - ``PATTERNS_DONE`` [24:0]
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
     - ``PACKET_BITS``
     - RW, shadowed
     - 0
     - ``PACKET_BITS`` [12:0]
   * - 0x044
     - ``SHIFT_LENGTH``
     - RW, shadowed
     - 0
     - ``SHIFT_LENGTH`` [12:0], shift packets per pattern
   * - 0x048
     - ``CAPTURE_PACKETS``
     - RW, shadowed
     - 0
     - ``CAPTURE_PACKETS`` [11:0], capture packets per pattern
   * - 0x04C
     - ``PATTERNS``
     - RW, shadowed
     - 0
     - ``PATTERNS`` [24:0]
   * - 0x050
     - ``CAPTURE``
     - RW, shadowed
     - 0
     - ``SETTLE`` [7:0], ``CAPTURE_PULSES`` [10:8]
   * - 0x100 + 0x10\ *h*
     - ``HOST_CFG[h]``
     - RW, shadowed
     - 0
     - ``MODE`` [1:0], ``IN_BITS`` [13:8], ``OUT_BITS`` [21:16]
   * - 0x104 + 0x10\ *h*
     - ``HOST_OFFSET[h]``
     - RW, shadowed
     - 0
     - ``OFFSET`` [11:0]
   * - 0x108 + 0x10\ *h*
     - ``HOST_BUILD[h]``
     - RO
     - build
     - ``IN_LANES`` [5:0], ``OUT_LANES`` [13:8], ``HOP`` [17:16]
   * - 0x10C + 0x10\ *h*
     - reserved
     - RO
     - 0
     - reads zero
   * - 0x200 + 0x20\ *h*
     - ``HOST_STATUS[h]``
     - RO
     - 0
     - ``FINISHED`` [0], ``FAIL`` [1]
   * - 0x204 + 0x20\ *h*
     - ``FAIL_COUNT[h]``
     - RO
     - 0
     - failing compares [31:0], saturating at 0xFFFF_FFFF
   * - 0x208 + 0x20\ *h*
     - ``FIRST_PATTERN[h]``
     - RO
     - 0
     - pattern of the first failing compare [23:0]
   * - 0x20C + 0x20\ *h*
     - ``FIRST_SHIFT[h]``
     - RO
     - 0
     - shift of the first failing compare [11:0]
   * - 0x210 + 0x20\ *h*
     - ``FIRST_MASK[h]``
     - RO
     - 0
     - failing lanes of the first failing compare [31:0]
   * - 0x214 to 0x21C + 0x20\ *h*
     - reserved
     - RO
     - 0
     - read zero

The per-host registers exist for *h* < ``NUM_HOSTS``. ``MODE`` is 0 for off,
1 for unload and 2 for compare. The value 3 is reserved and refused at start.
A host whose ``MODE`` is unload or compare is *active*.

Shadowed registers have a staging copy, which APB reads and writes, and a shadow
copy, which the session uses and which is loaded when a start is accepted.
Configuration writes are refused while the block is busy, so the shadow loaded
at an accepted start equals the staging copy.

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
     - ``START_IGNORED``
     - a start was ignored since the last accepted start
   * - 7
     - ``ACTIVE``
     - same as the ``ssn_active`` port

``ABORTED``, ``CFG_ERR`` and ``START_IGNORED`` are cleared when a start is
accepted.

CFG_ERROR
~~~~~~~~~

Each bit is a cause of the last refused start, and every cause that applies is
set. The register is cleared when a start is accepted. ``SLICE_BITS`` of a host
is max(``IN_BITS``, ``OUT_BITS``) in unload mode and ``IN_BITS`` + 2 ·
``OUT_BITS`` in compare mode, and its slice is the range [``OFFSET``,
``OFFSET`` + ``SLICE_BITS``) of packet bits. Each cause is evaluated on the
register values as they are, even where another cause makes them meaningless.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - no host is active
   * - 1
     - ``PACKET_BITS`` is below ``BW`` or above ``MAX_PACKET_BITS``
   * - 2
     - an active host's ``OFFSET`` + ``SLICE_BITS`` is above ``PACKET_BITS``
   * - 3
     - an active host's ``IN_BITS`` is 0 or above its ``IN_LANES``, or its
       ``OUT_BITS`` is 0 or above its ``OUT_LANES``
   * - 4
     - ``SHIFT_LENGTH`` is 0 or above 4,096
   * - 5
     - ``PATTERNS`` is 0 or above 2\ :sup:`24`
   * - 6
     - ``SETTLE`` is 0
   * - 7
     - ``CAPTURE_PULSES`` is 0 or above 4
   * - 8
     - (``CAPTURE_PACKETS`` + 1) · ``PACKET_BITS`` is below ``WINDOW`` ·
       ``BW`` (see Capture window)
   * - 9
     - the slice of an active host in unload mode overlaps the slice of another
       active host
   * - 10
     - a host's ``MODE`` is 3

Two slices [*a*, *b*) and [*c*, *d*) overlap when *a* < *d* and *c* < *b*.
Slices of hosts in compare mode may overlap or coincide.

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
     - ``ABORT``: an abort ended its drain
   * - 3
     - ``CFG_ERR``: a start was refused for its configuration
   * - 4
     - ``START_IGNORED``: a start was ignored

An event sets its bit in the cycle in which the matching port or ``STATUS``
change becomes visible. A W1C write clears the bits written with one at the end
of its decision cycle. When a W1C write and an event act on the same bit at the
same clock edge, the event wins. ``irq`` is high in cycle *t* + 1 exactly when
``IRQ_STATUS & IRQ_ENABLE`` is nonzero in cycle *t*.

The stream
----------

Bit order
~~~~~~~~~

A session's stream is the sequence of bits carried by its valid words, starting
with word 0 (see Alignment). Stream bit *j* is bit *j* mod ``BW`` of word
floor(*j* / ``BW``). It is packet bit *j* mod ``PACKET_BITS`` of packet
floor(*j* / ``PACKET_BITS``). Bit 0 of a word is therefore the earliest in the
stream, and a packet can start at any bit of a word. There is no padding
anywhere in the stream.

Slices
~~~~~~

Slice bit *i* of host *h* is packet bit ``OFFSET`` + *i* of every packet. The
slice holds, from slice bit 0 up:

.. list-table::
   :header-rows: 1

   * - Mode
     - Slice bits
     - What the host does
   * - unload
     - ``IN`` [0, ``IN_BITS``), then unused bits up to ``SLICE_BITS``
     - takes ``IN``, replaces slice bits [0, ``OUT_BITS``) with its out bits
       and passes the other slice bits unchanged
   * - compare
     - ``IN`` [0, ``IN_BITS``), expected [``IN_BITS``, ``IN_BITS`` +
       ``OUT_BITS``), mask [``IN_BITS`` + ``OUT_BITS``, ``SLICE_BITS``)
     - takes all three, passes the slice unchanged
   * - off
     - none
     - passes every bit unchanged

``IN`` bit *i* goes to ``chan_in`` lane *i*, and at a shift the lanes at or
above ``IN_BITS`` are driven low. Out bit *i* and expected and mask bit *i*
belong to ``chan_out`` lane *i*. A set mask bit means compare. Bits of
the bus outside the slices of active unload hosts are never changed.

Packets of a session
~~~~~~~~~~~~~~~~~~~~

With ``S`` = ``SHIFT_LENGTH``, ``C`` = ``CAPTURE_PACKETS`` and ``P`` =
``PATTERNS``, a session's stream holds *T* = ``P`` · (``S`` + ``C``) + ``S`` + 1
packets in ceil(*T* · ``PACKET_BITS`` / ``BW``) valid words. Packet *n* is:

* for *n* < ``P`` · (``S`` + ``C``), with *p* = floor(*n* / (``S`` + ``C``))
  and *q* = *n* mod (``S`` + ``C``): a *shift packet* of pattern *p* when *q* <
  ``S``, else a *capture packet*;
* for *n* − ``P`` · (``S`` + ``C``) < ``S``: a *final unload packet*;
* for *n* = *T* − 1: the *trailer*.

The shift packets, the final unload packets and the trailer are the session's
*shift-type packets*. They are numbered in stream order with the shift index
*k* = 0 to (``P`` + 1) · ``S``, the trailer being the last. Every active host
shifts once for each shift and final unload packet, so shift *k* is the shift
of the shift-type packet with index *k*, for *k* < (``P`` + 1) · ``S``. A host
never shifts for a capture packet or the trailer. Bits of the rest of the last
word, past the end of packet *T* − 1, pass unchanged.

Samples, out bits and compares
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sample *k* of a host is its ``chan_out`` lanes [0, ``OUT_BITS``) in the cycle of
shift *k*. The out bits, or the expected and mask bits, in the slice of the
shift-type packet with index *k* + 1 belong to sample *k*. Capture packets
carry no out, expected or mask bits, and pass unchanged.

Samples 0 to ``S`` − 1 are taken during the first pattern's load and show what
the chains held before the session, which no stream controls. So:

* in unload mode, the out bits of shift-type packets 0 to ``S`` are zero, and
  those of packet *k* + 1 for *k* ≥ ``S`` are sample *k*;
* in compare mode, the expected and mask bits of shift-type packets 0 to ``S``
  are ignored, and sample *k* for *k* ≥ ``S`` is compared with those of
  packet *k* + 1.

Sample *k* ≥ ``S`` holds the response of pattern floor(*k* / ``S``) − 1 at
shift *k* mod ``S``. A compare *fails* when (sample XOR expected) AND mask is
nonzero. Each failing compare increments ``FAIL_COUNT``, which holds at
0xFFFF_FFFF once it gets there. The first failing compare of a session, of
sample *k*, sets ``HOST_STATUS.FAIL`` and records floor(*k* / ``S``) − 1 in
``FIRST_PATTERN``, *k* mod ``S`` in ``FIRST_SHIFT`` and its failing lanes,
(sample XOR expected) AND mask, in ``FIRST_MASK``. A session's out stream and results thus depend only on its
configuration, its input stream and the cores' captures.

Alignment
~~~~~~~~~

Word 0 of a session is the first word with ``ssn_in_valid`` high on ``ssn_in``
in cycle *A* or later, where *A* is the first cycle in which ``ssn_active`` is
high. Every host counts from that same word. Words that entered before it pass
unchanged, and so do the words after a host has finished. A word with
``ssn_in_valid`` low is idle: it passes through uncounted, and its data is
undefined at the output. The network takes a word in every cycle in which
``ssn_in_valid`` is high and never stalls.

Timing
------

Latency
~~~~~~~

A word on ``ssn_in`` in cycle *c* reaches ``ssn_out`` in cycle *c* +
``NETWORK_LATENCY``, with ``ssn_out_valid`` equal to its ``ssn_in_valid``, in
every mode, in idle and during a session. The input stage takes 1 cycle, each
host 4 and each repeater stage 1. A word on ``ssn_in`` in cycle *c* is *seen by
host h* in cycle *c* + ``D(h)``, and it leaves host *h* with that host's out
bits 4 cycles later.

A slice *completes* in the word that holds its last bit. Let *W* be the cycle
in which host *h* sees the word that completes one of its slices. Then:

.. list-table::
   :header-rows: 1

   * - Slice of
     - Host *h*
   * - a shift or final unload packet
     - drives ``shift_en`` high in cycle *W* + 2 with the slice's ``IN`` bits
       on ``chan_in`` from that cycle on, and takes the sample of that shift in
       cycle *W* + 2
   * - a shift-type packet with index *k* + 1 ≥ ``S`` + 1, compare mode
     - shows the compare of sample *k* in its result registers from cycle *W*
       + 3
   * - the trailer
     - sets ``HOST_STATUS.FINISHED`` and drives ``scan_en`` low from cycle *W*
       + 4
   * - a capture packet
     - nothing

``shift_en`` can be high in consecutive cycles, and a host shifts at most once
per cycle.

Capture window
~~~~~~~~~~~~~~

Let the last shift of a pattern's load (the shift of a shift packet with *q* =
``S`` − 1) be in cycle *x*. Then:

* ``scan_en`` is low from cycle *x* + 1;
* ``capture_en`` is high in cycles *x* + 1 + ``SETTLE`` to *x* + ``SETTLE`` +
  ``CAPTURE_PULSES``, so ``scan_en`` is low for exactly ``SETTLE`` cycles
  before the first pulse;
* ``scan_en`` rises in cycle *r* = *x* + 2 + ``SETTLE`` + ``CAPTURE_PULSES``,
  after one idle cycle that follows the last pulse;
* ``shift_en`` stays low in cycles *r* to *r* + ``SETTLE`` − 1, so the next
  shift comes no earlier than cycle *x* + ``WINDOW``, with ``WINDOW`` = 2 ·
  ``SETTLE`` + ``CAPTURE_PULSES`` + 2.

The last bits of the slices of a pattern's last shift packet and of the next
shift packet are (``C`` + 1) · ``PACKET_BITS`` stream bits apart. Where they
fall in their words drifts from pattern to pattern, and gaps in the stream only
add time, so the start check takes the worst alignment and refuses a
configuration unless (``C`` + 1) · ``PACKET_BITS`` ≥ ``WINDOW`` · ``BW``. A
configuration that passes never has a slice waiting for its shift. After the
last shift of the final unload there is no capture, and ``scan_en`` stays high
until the host finishes.

Sessions
--------

Starting a session
~~~~~~~~~~~~~~~~~~

A start request is a write of one to ``CTRL.START``. Its request cycle *R* is
the write's decision cycle, and it is arbitrated in cycle *R* + 1. A start
arbitrated while the block is busy, or while an abort drains, is ignored: it
sets ``STATUS.START_IGNORED`` and ``IRQ_STATUS.START_IGNORED`` in cycle *R* +
2 and changes nothing else.

A start arbitrated while the block is idle is accepted:

* the shadow registers are loaded from the staging registers at the end of
  cycle *R* + 1, so every configuration write that completed before the start
  is part of the session;
* from cycle *R* + 2, ``done``, ``pass``, ``fail``, ``CFG_ERROR``,
  ``STATUS.ABORTED``, ``CFG_ERR`` and ``START_IGNORED``, ``PROGRESS`` and every
  host's result registers are zero, and ``STATUS.BUSY`` is high;
* the configuration is checked, and the outcome shows in cycle *K* = *R* +
  ``NUM_HOSTS`` + 4.

If the start is refused, in cycle *K* ``done`` and ``fail`` rise,
``STATUS.CFG_ERR`` and ``CFG_ERROR`` show the causes, ``STATUS.BUSY`` falls,
and ``IRQ_STATUS.DONE``, ``FAIL`` and ``CFG_ERR`` are set. Nothing else happens.

If it is accepted, the session begins in cycle *B* = *K*: every active host's
``scan_en`` rises, and ``chan_in`` of every host is zero. ``ssn_active``
rises in cycle *A* = *B* + ``SETTLE``, after every active host's ``scan_en``
has been high for ``SETTLE`` cycles. Host 0 sees word 0 in cycle *A* + 1 at
the earliest, so its first shift comes in cycle *A* + 3 or later. Hosts that
are off keep ``scan_en``, ``shift_en`` and ``capture_en`` low and ``chan_in``
zero throughout.

The block is *busy* from cycle *R* + 2 of an accepted start until the cycle
before ``done`` rises, or until the end of an abort's drain. ``PROGRESS``
counts the patterns whose first capture pulse the lowest-numbered active host
has driven, one cycle after that pulse.

Session end
~~~~~~~~~~~

Let *F* be the first cycle in which every active host's
``HOST_STATUS.FINISHED`` is set. In cycle *E* = *F* + 1, unless an abort was
arbitrated in cycle *F* or earlier:

* ``done`` rises, ``ssn_active`` and ``STATUS.BUSY`` are low, and ``pass`` or
  ``fail`` is set;
* ``IRQ_STATUS.DONE``, and ``FAIL`` with ``fail``, are set.

``fail`` is high when any host in compare mode has ``HOST_STATUS.FAIL`` set,
and ``pass`` is high otherwise.

``done`` can rise before the last changed words have left the network, because
a host finishes when its trailer's word leaves the host, not the network. The
last word that any host changes leaves ``ssn_out`` no later than cycle *E* +
``NETWORK_LATENCY`` − 6. A receiver therefore takes the out stream by its
word count, ceil(*T* · ``PACKET_BITS`` / ``BW``) valid words from word 0, and
not by ``done``. ``done``, ``pass`` and ``fail`` hold until the
next start is accepted. A start arbitrated in cycle *E* or later is served.

Aborting a session
~~~~~~~~~~~~~~~~~~

An abort request is a write of one to ``CTRL.ABORT``. Its request cycle *Q* is
the write's decision cycle, and it is arbitrated in cycle *Q* + 1. An abort
while the block is not busy does nothing, and neither does an abort arbitrated
while an earlier abort drains. A write with both ``START`` and ``ABORT`` set
acts as an abort on a busy block, and its start is then ignored and flagged
like any start on a busy block. On an idle block it acts as a start.

An abort arbitrated while the block is busy, up to and including cycle *E* − 1,
ends the session. It reaches every host directly, not through the bus:

* from cycle *Q* + 2, ``scan_en``, ``shift_en`` and ``capture_en`` of every host
  are low and ``ssn_active`` is low, and ``chan_in`` holds its value;
* a host changes no word that it sees in cycle *Q* − 1 or later, so every
  later word passes unchanged;
* every host's result registers, ``FINISHED`` included, keep the values they
  have in cycle *Q* + 2, so the compare of a slice that completes in a word
  seen in cycle *Q* − 1 or earlier still counts, and so does ``FINISHED`` of a
  trailer seen in cycle *Q* − 2 or earlier;
* ``done``, ``pass`` and ``fail`` stay low;
* a marker of the aborted session can still be in the network, and a host of a
  new session would align to it, so the block drains for
  ``NETWORK_LATENCY`` cycles: in cycle *Q* + 2 + ``NETWORK_LATENCY``,
  ``STATUS.BUSY`` falls, and ``STATUS.ABORTED`` and ``IRQ_STATUS.ABORT`` are
  set. A start arbitrated in that cycle or later is served.

An abort arbitrated before *K* of an accepted start ends it before *B*:
``scan_en`` and ``done`` do not rise, and ``CFG_ERROR`` and ``STATUS.CFG_ERR``
stay clear even for a configuration that the check would refuse. The abort
bound is therefore ``NETWORK_LATENCY`` + 2 cycles from *Q* to an idle block. A
restarted session with the same stream gives the same out stream and results,
because the first-load samples are never shown.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - start arbitrated in cycle *E* − 1 or earlier of a session
     - ignored and flagged
   * - start arbitrated in cycle *E*
     - accepted
   * - abort arbitrated in cycle *E* − 1
     - acts, ``done`` does not rise
   * - abort arbitrated in cycle *E*
     - finds the block idle and does nothing
   * - configuration write in cycle *R* + 3, the earliest after a start
     - refused, busy
   * - configuration write in cycle *E* − 1
     - refused, busy
   * - W1C write and an event on one ``IRQ_STATUS`` bit at one edge
     - the bit is set
   * - ``rst_n`` low in the decision or completion cycle of a write
     - the write is lost
