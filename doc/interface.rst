Interface specification
=======================

``cj_roe_top`` connects four CPRI framers, two Ethernet MACs, an APB master
and a time-of-day source. This chapter gives what an integrator and a
testbench see at those ports, and the architecture chapter gives the design
behind them.

Clocks and resets
-----------------

Every port except APB is synchronous to ``clk``. APB is synchronous to
``pclk``. The two clocks are unrelated. ``pclk`` can run at any frequency up
to that of ``clk`` and can be slower than ``clk`` by any factor, which only
makes each access take longer. The constraints time the ``pclk`` side at
100 MHz, so a faster ``pclk`` needs the block timed again at its period.

``rst_n`` (core) and ``presetn`` (APB) are active low, asserted
asynchronously and released inside the block through two-flop reset
synchronizers, so the block leaves reset two cycles of its clock after the
input rises.

Core reset alone:

- All datapath state, tables, configuration banks and counters return to
  zero. The egress timelines stop and every port is idle.
- While the core is in reset, ``rx_tready``, ``tx_tvalid``, ``fo_valid``,
  ``fco_valid`` and ``irq`` are low, framer ingress beats and fast C&M
  ingress bytes are ignored, and APB accesses complete with ``pslverr``
  high and ``prdata`` zero. The register chapter gives the rules for APB
  accesses under Resets.
- The core leaves reset on the second rising edge of ``clk`` after ``rst_n``
  rises. ``rx_tready`` is registered and rises one cycle later, and from that
  cycle framer and fast C&M inputs are taken as in normal operation.
- The core then clears its RAMs. The register unit clears the per-flow
  counters for 4096 cycles, and APB accesses are refused in that time as in
  reset. The table copies held in RAM are swept to zero in the first 512
  of those cycles, and the datapath treats every table word as zero
  meanwhile. The playout buffer clears its validity RAM for 32768 cycles and
  takes no packet until then, so received frames wait in the receive buffer
  and are dropped and counted once it is full.

APB reset alone:

- Only the ``pclk`` side of the APB bridge resets. Configuration, tables and
  counters are kept and traffic is not disturbed.
- An access that the core has taken runs to its end inside the core (a write
  takes effect) and its answer is dropped. An access that ``presetn`` cuts
  before the core has taken its request runs once or not at all, with its
  own address and data.
- After ``presetn`` rises, the APB side holds the first access with
  ``pready`` low until the core reports ready, which it does once it is out
  of reset and past its counter clear, runs no access and has seen the end
  of the APB reset. The APB side cannot tell a core in reset from a core
  that has not yet seen the end of the APB reset, so in that time it refuses
  only partial writes (register chapter, Access rules). The held access then
  runs with its own data, and later accesses follow the core reset rules
  above.
- The hold takes a few cycles of each clock when the core is idle. When the
  core is still running an access that the APB reset cut, the hold lasts
  until that access ends, which for a COMMIT with GO is its validation
  (register chapter, Commit). When the core is in reset or clearing its
  counters, the hold lasts until the clear has ended.

Both resets, as at power-up:

- In either order, the core reset decides what happens in the core. An
  access that the core had not taken when the core reset asserted never
  runs, and one that it was still running is cut as under the core reset
  alone.
- After both resets are released, in either order, the first access waits
  as after an APB reset alone until the core has finished its counter clear,
  and then runs with its own data.
- A core reset that asserts after the APB side has seen the core ready
  following its own reset is a core reset alone, and accesses are refused
  until the clear has ended.

Ports
-----

Link ``L`` (0 to 3) uses slice ``L`` of every link vector, for instance
``fi_data[64L+63:64L]``. Port ``P`` (0 or 1) uses slice ``P`` of every port
vector. The slice column says whether a port is a link vector, a port vector
or a single port, and the width is that of one slice. The meaning ends with
the clock that the port is timed on.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Slice
     - Width
     - Meaning
   * - ``clk``
     - in
     - none
     - 1
     - core clock
   * - ``rst_n``
     - in
     - none
     - 1
     - core reset, active low, asserted asynchronously and released on
       ``clk``
   * - ``fi_valid``
     - in
     - link
     - 1
     - framer ingress beat valid, push only (``clk``)
   * - ``fi_data``
     - in
     - link
     - 64
     - beat bytes, byte ``j`` at ``[8j+7:8j]``, B/8 bytes valid from lane 0
       (``clk``)
   * - ``fi_hfn``
     - in
     - link
     - 8
     - HFN (Z) of the beat's first byte, 0 to 149 (``clk``)
   * - ``fi_bf``
     - in
     - link
     - 8
     - basic frame number (X) of the beat's first byte (``clk``)
   * - ``fi_offset``
     - in
     - link
     - 9
     - byte offset of the beat's first byte in its basic frame (``clk``)
   * - ``fo_ready``
     - in
     - link
     - 1
     - framer egress pull (``clk``)
   * - ``fo_valid``, ``fo_data``, ``fo_hfn``, ``fo_bf``, ``fo_offset``
     - out
     - link
     - 1, 64, 8, 8, 9
     - framer egress beat and its position (``clk``)
   * - ``fci_valid``, ``fci_data``, ``fci_last``, ``fci_error``
     - in
     - link
     - 1, 8, 1, 1
     - fast C&M frame bytes from the framer, push only (``clk``)
   * - ``fco_valid``, ``fco_data``, ``fco_last``, ``fco_error``
     - out
     - link
     - 1, 8, 1, 1
     - fast C&M frame bytes to the framer (``clk``)
   * - ``fco_ready``
     - in
     - link
     - 1
     - framer takes the fast C&M byte (``clk``)
   * - ``tx_tdata``, ``tx_tkeep``, ``tx_tlast``, ``tx_tuser``, ``tx_tvalid``
     - out
     - port
     - 64, 8, 1, 1, 1
     - AXI4-Stream toward the MAC, ``tx_tuser`` marks an aborted frame
       (``clk``)
   * - ``tx_tready``
     - in
     - port
     - 1
     - MAC accepts the beat (``clk``)
   * - ``rx_tdata``, ``rx_tkeep``, ``rx_tlast``, ``rx_tuser``, ``rx_tvalid``
     - in
     - port
     - 64, 8, 1, 1, 1
     - AXI4-Stream from the MAC, ``rx_tuser`` marks a MAC-detected error
       (``clk``)
   * - ``rx_tready``
     - out
     - port
     - 1
     - high except in core reset (``clk``)
   * - ``eth_link_up``
     - in
     - port
     - 1
     - port link status from the MAC (``clk``)
   * - ``tod``
     - in
     - none
     - 64
     - time of day, ``{seconds[31:0], nanoseconds[31:0]}`` (``clk``)
   * - ``pclk``
     - in
     - none
     - 1
     - APB clock
   * - ``presetn``
     - in
     - none
     - 1
     - APB reset, active low, asserted asynchronously and released on
       ``pclk``
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - none
     - 1, 1, 1, 18, 32, 4, 3
     - APB4 slave request (``pclk``)
   * - ``pready``, ``prdata``, ``pslverr``
     - out
     - none
     - 1, 32, 1
     - APB4 slave response (``pclk``)
   * - ``irq``
     - out
     - none
     - 1
     - level interrupt (``clk``)

Framer streams
--------------

A basic frame is a byte stream of 16 control-word-sized words, 16*T/8 bytes
for a CPRI word length T (set per link as ``T/8`` from 1 to 20). The first
``T/8`` bytes are the control word of the basic frame, the rest is the IQ
area. A beat carries the next ``B/8`` bytes of that stream, B being the
link's beat width (8 to 64 bits in steps of 8), so a beat can hold the end of
one basic frame and the start of the next. The sideband names the position
of the beat's first byte.

Ingress beats are pushed with ``fi_valid``, at most one per cycle. The link
needs ``16*T/B`` beats per basic frame, which must not exceed 149, and a
commit above that is refused. Basic frames come at the CPRI rate, one every
149.7 core cycles at 575 MHz. The beats of a basic frame can come on
consecutive cycles or be spread out, but all of them fall within that basic
frame's own period. The latency figures of this chapter hold for beats
spread evenly (Close estimate, below). A beat whose sideband is not the expected next
position is counted as a resynchronization, and the tracker waits for a beat
with offset 0 and X 0 before it takes data again. The wait starts after the
beat that breaks the sequence, also when that beat has offset 0 and X 0, so
data resumes at the next X 0. Bytes of a partial basic frame at that point
are dropped. An AxC packet that is open at a
resynchronization is discarded and never sent, but its sequence number is
used, so the far end sees the loss as a gap.

The tracker labels beats from the sideband and counts BFN. It takes the BFN
from the control bytes mapped as BFN low and high. The tracker takes data
from the first beat with offset 0 and X 0, and the link goes live at the next
hyperframe start after it has taken both BFN bytes. Before that, IQ bytes,
slow C&M, VSD and Ctrl_AxC bytes are not used and no ingress hyperframe start
is signalled, so no packet and no egress start carries a counted BFN.

Once the link is live, the BFN is checked once per hyperframe, at the start
of the next one. The received BFN (the low byte and bits 3:0 of the high
byte, as one 12-bit value) is compared with the count. If they differ,
TRK_BFN_ERR counts one and the count continues from the received value. A
hyperframe in which either byte did not arrive is not checked, and the count
advances. A BFN corrupted in one hyperframe therefore counts twice, once at
the end of that hyperframe and once at the end of the next, when the correct
value is taken back, and this holds also when a BFN increment lies between
them.

An HFN byte is compared with the HFN that the sideband gives its hyperframe
and counted once when it differs. Its value is not taken, because the labels
come from the sideband.

Egress beats are pulled. Once the link's egress timeline has started,
``fo_valid`` stays high and ``fo_data`` with its sideband shows the next
beat. The beat is taken in a cycle with ``fo_ready`` high and the next one is
shown in the following cycle. Lanes above ``B/8`` are zero. A beat whose
data was not assembled when the builder queued it goes out as zeros with the
correct sideband and counts as an underrun (see builder underrun). Before the
start, and while egress is disabled, ``fo_valid`` is low.

Fast C&M frames from the framer are byte streams without FCS: DA, SA, type
and payload, ``fci_last`` on the last byte. ``fci_error`` on any byte drops
the frame. Frames toward the framer use ``fco_valid`` and ``fco_ready`` with
the same layout, and ``fco_error`` on the last byte marks a frame whose
CRC-32 failed on the way through the block.

Ethernet ports
--------------

Both AXI4-Stream ports are 64 bits wide with little-endian lanes: frame byte
``k`` is in lane ``k%8`` of beat ``k/8`` and ``tkeep`` marks the valid lanes,
which are contiguous from lane 0. Every frame carries its FCS, because the
MAC runs in FCS pass-through. Frames have no VLAN tag.

TX follows AXI4-Stream: a beat shown with ``tx_tvalid`` stays unchanged until
``tx_tready`` takes it. When a port fails during a frame, the beat already
shown is held until the MAC takes it, and then one closing beat is sent with
``tx_tlast`` and ``tx_tuser`` high, ``tx_tkeep`` 8'h01 and zero data. The MAC
must discard a frame that ends with ``tx_tuser`` high. If the held beat
already ends the frame, the frame counts as sent and no closing beat
follows. A failed port sends nothing else until software restores it. The
links whose primary port it is then move back to it.

A port fails when ``eth_link_up`` is low, when ``tx_tready`` stays low for
the programmed stall limit inside a frame, or when software disables it.
``eth_link_up`` is registered, so the port fails two cycles after the first
cycle in which it is low, and the rules above apply to the beat shown in that
cycle. Every link it served moves to its backup port. Links listed in the
failed port's shed mask are shed instead, and their packets are dropped at
their close and counted at the packetizer (PKT_SHED). Frames of a shed link
that were already queued are dropped from the queue and counted there as
well. TX_ABORT counts only frames ended by a closing beat. Such a frame stays
queued and is counted again when it is sent whole (TX_FRAMES) or dropped with
its shed link (PKT_SHED), so TX_ABORT counts attempts and not packets. Every
closed packet ends in exactly one of TX_FRAMES, PKT_NOPAGE, PKT_CAP and
PKT_SHED. An AxC packet discarded at a resynchronization or a bank change is
never closed and counts in none of them.

RX accepts a beat in every cycle outside core reset. A frame is stored whole
before it is looked at, and a frame that breaks one of these rules is dropped
whole and counted once, under the first port counter that applies:

- RX_OVERFLOW: the frame is longer than 1530 bytes or does not fit the 4 KB
  receive buffer.
- RX_MAC_ERR: ``rx_tuser`` is high on any beat, a beat before the last has
  ``rx_tkeep`` other than 8'hFF, the last beat has ``rx_tkeep`` zero or not
  contiguous from lane 0, or the frame is shorter than 64 bytes.
- RX_CRC: the CRC-32 is wrong.

Nothing of a dropped frame is kept, so the frame after it is taken as if the
dropped one had never arrived.

Time of day
-----------

``tod`` is sampled at every ingress hyperframe start and can be read with the
hyperframe's label. The timed start mode compares ``tod`` against a
programmed 64-bit start time as one unsigned number.

Positions
---------

A link position is the label (BFN 0 to 4095, HFN 0 to 149, X 0 to 255). Its
linear form is ``p = (BFN*150 + HFN)*256 + X``, below ``P = 157286400``, and
a linear hyperframe is ``BFN*150 + HFN``, below 614400. Sums and differences
of positions are taken modulo P, and a difference is read as signed in
``(-P/2, P/2]``. "At or after h" for hyperframes means ``(x - h) mod 614400``
is below 307200.

Inside a basic frame the IQ area is one bit sequence, in order of byte and
then bit 7 down to bit 0. A container is ``N_c`` consecutive bits of it from
its first bit. AxC payloads are the same sequence, so a byte-aligned
container maps to payload bytes one to one.

Frames
------

Every RoE frame the block sends has this layout. Multi-byte fields are big
endian, and a MAC address register value has its bits [47:40] in the first
byte on the wire.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 5
     - destination address, the link's peer MAC
   * - 6 to 11
     - source address, the link's local MAC
   * - 12, 13
     - RoE EtherType (per link)
   * - 14
     - ``ver`` (bits 7:6, zero) and ``pkt_type`` (bits 5:0): 0x00 for control, the link's AxC data type for AxC
   * - 15
     - ``S`` (bit 7), ``E`` (bit 6, zero on AxC, VSD and Ctrl_AxC packets), ``flow_id`` (bits 5:0)
   * - 16 to 19
     - ``T`` (bit 31), then a 31-bit sequence number (T=0) or timestamp (T=1)
   * - 20 to 23
     - extended header word, below
   * - 24
     - control subtype, control packets only: 0x10 slow C&M, 0x11 VSD, 0x12 Ctrl_AxC
   * - 24 or 25 on
     - payload, then pad bytes of zero up to a 60-byte frame, then the FCS

Extended header word:

.. list-table::
   :header-rows: 1

   * - Bits
     - AxC
     - VSD and Ctrl_AxC
     - Slow C&M
   * - 31:24
     - HFN of the first basic frame
     - HFN of the first hyperframe
     - zero
   * - 23:17
     - X of the first basic frame, bits 7:1
     - segment index in the hyperframe, bits 7:1
     - zero
   * - 16
     - X of the first basic frame, bit 0
     - segment index in the hyperframe, bit 0
     - first segment of a frame (F)
   * - 15
     - zero
     - zero
     - abort, with E=1
   * - 14:12
     - zero
     - zero
     - valid bits of the last byte, 0 meaning 8, with E=1
   * - 11:6
     - zero
     - zero
     - zero
   * - 5:0
     - pad bytes
     - pad bytes
     - pad bytes

Receivers that do not know the extended header still find the payload,
because its size is fixed. The payload length is the frame length less the
header, the FCS and the pad.

The sequence number counts the flow's packets from a programmed first value
and wraps at 2^31. The first value is loaded when the flow becomes enabled in
the bank in force, so a flow enabled in both banks keeps counting across a
commit. The number advances for every packet the flow closes, including one
dropped inside the block, so the far end sees the loss. The timestamp is the
linear position ``p`` of the packet's first basic frame (AxC), or
``(BFN*150 + HFN)*256`` of its first hyperframe (VSD and Ctrl_AxC). T is
chosen per flow. Slow C&M always uses sequence numbers and a commit with T=1
on it is refused.

AxC flows
~~~~~~~~~

A packet holds ``N_bf`` consecutive basic frames of one container
(``N_bf`` per link, 1 to 256), ``N_bf*N_c`` bits in basic-frame order, padded
with zero bits to a byte. Packet boundaries lie on a grid of ``N_bf`` basic
frames counted from the link's origin, shifted by the container's phase. The
origin is X=0 of the first hyperframe that the tracker takes after a reset
or after ingress becomes enabled in the bank in force, and a commit that
changes ``N_bf`` moves it to the hyperframe where the mapper switches banks.
A container's basic frames before its first boundary are not carried.
``S`` is set when the packet contains a basic frame with X=0.

A packet closes at the beat that carries its container's last byte in its
last basic frame, before that basic frame ends. While beats keep coming, a
lone packet leaves 46 to 61 cycles after that beat, and up to about 71
cycles later when it closes in the first basic frame after a restart of the
packet grid, which the gather holds while it restarts. A packet whose last
basic frame the framer leaves unfinished can stay held until the framer
sends more beats.

A commit keeps a container when ingress is enabled in both banks, ``N_bf``
is the same in both, and so are the container's enable, ``N_c``, phase,
method and method 1 block length and stuffing bits. These are the fields
that the packet and the stuffing count carry from one basic frame to the
next. The first bit, the method 3 sample bits and the method 3 mask are not
compared, because every basic frame takes them from its own bank. The packet
of a kept container that is open at h is not disturbed. It closes at its
usual boundary with ``N_bf`` basic frames, those from h on cut by the new
bank, and its header fields come from the bank of its first basic frame. It
leaves on the port of the bank in force when it is sent.

The packet of any other enabled container that is open at a bank change is
discarded and never sent, but its sequence number is used. The far end
counts the gap and fills the missing basic frames with zeros, counted as
lost, so no packet holds fewer than ``N_bf`` basic frames. No transmit
counter counts the discarded packet. The container's first packet in the new
bank starts at the first boundary of its new phase at or after X=0 of the
hyperframe where the mapper switches banks.

When the start of ``h`` falls inside a beat, the IQ lanes of that beat below
the first IQ byte of X=0 belong to X=255 of ``h - 1`` and are cut with the
old bank, so a packet that closes at X=255 is sent whole.

Stuffing bits are sent as zero and played back as received:

- Method 1: over a block of ``2^k`` basic frames counted from the same
  origin, the last ``N_st`` bits of the container are stuffing.
- Method 3: a 256-bit mask per container marks the basic frames whose
  container ends with one stuffing sample of the programmed width.

Method 1 blocks are not shifted by the container's phase. A block of more
than 256 basic frames (``k`` of 9 to 15) spans ``2^(k-8)`` hyperframes, and
blocks follow one another from the origin across hyperframe and BFN
boundaries. We do not start the count again at each hyperframe, because the
far end takes the container as one block of ``2^k`` basic frames and would
read stuffing in place of samples.

A resynchronization moves neither the grid nor the blocks. Basic frame
``n`` of the count from the origin is the one whose packet boundary and block
place are used, a boundary falling where ``(n - phase) mod N_bf`` is 0 and
a method 1 block starting where ``n mod 2^k`` is 0. While the link runs,
``n`` goes up by one per basic frame taken. The first basic frame after a
resynchronization gets

``n = n_last + ((p - p_last) mod 157286400)``

where ``p`` is its position and ``p_last`` and ``n_last`` belong to the last
basic frame taken before the resynchronization. A position here is
``256 * hyperframe + X``, with the linear hyperframe that the tracker gives
the beat, and 157,286,400 is the range of positions. Its packets start at the
first boundary at or after it, and method 1 stuffing follows its place in the
block. Only a reset, enabling ingress or a commit that changes ``N_bf``
sets a new origin. Note
these consequences:

- A BFN correction (TRK_BFN_ERR) changes later positions but not ``n``, so
  the grid does not move with it.
- The first hyperframe after a resynchronization is labelled with the BFN
  counted before the loss, so a loss across a BFN increment is counted with
  that BFN, and the grid then lies off the positions that the corrected BFN
  gives, by ``38400 * j mod N_bf`` basic frames for j missed increments.
- When ``N_bf`` divides 256 and every ``k`` is 8 or less, the result is the
  same as starting again at the hyperframe where the tracker takes data.

As an example, take N_bf = 28 and an origin at position 0. The last basic
frame before a resynchronization is at position 299 (n = 299), and the
tracker takes data again at position 1280 (X=0 of hyperframe 5). Then
n = 1280, which is 20 modulo 28, so a container of phase 0 opens its first
packet 8 basic frames later, at X=8.

A bank change takes precedence over this count. The tracker makes its bank
decision at every hyperframe start it takes, including the one where it
takes data again, so the new bank starts there when that hyperframe is at or
after ``h``, also when ``h`` passed during the wait. When the commit keeps
``N_bf``, the count above goes on and the new bank's phases apply from that
hyperframe. When it changes ``N_bf``, that hyperframe becomes the new
origin, with ``n`` = 0 at its X=0. In the example, a commit
with any h from 2 to 5 that changes ``N_bf`` gives n = 0 at position 1280,
and a container of phase 0 opens its first packet at X=0 of hyperframe 5.

VSD and Ctrl_AxC flows
~~~~~~~~~~~~~~~~~~~~~~

The flow's control-word bytes form V bytes per hyperframe, in ascending
control word number and ascending Y. For Ctrl_AxC this is the order of
column Xs=0, then Xs=1, and so on. A packet holds ``K_hf`` whole hyperframes
and is sent as soon as its last byte is in. When V exceeds 1500 bytes,
``K_hf`` is one and a hyperframe is cut into segments of a programmed size,
the last one shorter. ``S`` is set on a packet that starts a hyperframe.
Software keeps every packet between 64 and 1500 bytes of payload.

The packetizer closes an unsegmented packet at ``min(K_hf * V, 1500)``
bytes of payload, and a segment at the programmed size or at the bytes of V
left in the hyperframe, whichever is less, even when the programmed size is
above 1500. Bytes that the map delivers beyond these limits are not sent, so
a packet is never longer than its configuration allows. An enabled flow with
V or K_hf at zero, or with a segment size of zero and V above 1500, sends no
packet.

Slow C&M flow
~~~~~~~~~~~~~

The slow C&M line bit sequence is the mapped control-word bytes in order,
each byte taken LSB first, or MSB first when the link's bit order bit is set.
HDLC runs on that sequence: flags of 01111110, a zero inserted after five
ones of frame content, seven or more ones as an abort, flags between frames.

The FCS is FCS-16, computed bit serially over the body bits in line order
with the register preset to ones and the reflected polynomial 0x8408. Its
complement is sent, bit 0 first. The receiver strips the flags and the FCS
and checks that the register over body and FCS ends at 0xF0B8.

Body bits ``b0, b1, ...`` fill payload bytes eight at a time, ``b(8k)`` going
to bit 0 of byte ``k`` in LSB-first order and to bit 7 in MSB-first order. A
last byte with ``n`` valid bits is shifted left by ``8-n`` and padded with
zeros. In MSB-first order the ``n`` bits are already at bits 7 to ``8-n``
and only the zeros are added. ``n`` goes into the extended header (0 meaning
8). A frame is split into segments of ``P_cm`` bytes (64 to 1500). The first segment has
``F`` set and the last segment has ``E`` set, so a frame of one segment
carries both. A frame that fails its CRC, is aborted on the line or exceeds
the programmed maximum ends with ``E`` and ``abort`` set if part of it has
already been sent, or is dropped whole otherwise. A frame whose body and FCS
are 16 bits or fewer is counted as a CRC error. The transmitter regenerates
the flags, the stuffing and the FCS.

At the far end a frame is a run of consecutive sequence numbers from a
segment with ``F`` to the next segment with ``E``. ``F`` is specific to this
block, so the far end must be a block of this kind or set ``F`` the same
way. A peer that leaves bit 16 at zero gets no slow C&M frame through, and
each of its frames counts once as HDO_REASM.

Reassembly keeps a window of 32 numbers that starts at the head, the lowest
number not yet sent on or dropped. A segment is judged by its distance
``d = (seq - head) mod 2^31``:

- ``d`` of ``2^31 - 1024`` or more (up to 1024 numbers behind the head): a
  repeat or a late segment of a frame already sent or dropped. It is counted
  as HDO_DUP and ignored.
- ``d`` below 32, number already held: a repeat, counted as HDO_DUP and
  ignored.
- ``d`` below 32, number not held, place ``d`` within the free ring space
  (below): the segment is stored at place ``d``.
- Any other segment while the window holds one: the segment waits at the
  input while the frame at the head is sent if it is complete and dropped if
  it is not, and is then judged again. If the frame at the head is complete
  and cannot be sent because the line queue is full (below), the segment is
  discarded and counted instead.
- ``d`` from 1 to 31 while the window holds nothing, place ``d`` outside the
  free ring space: the segment waits at the input in the same way. The empty
  window is dropped, which counts the frame in front of the segment, because
  that frame is late or lost and nothing of it is held.
- Any other segment while the window holds nothing: reassembly waits for a
  first segment from then on, and this segment is the first one judged that
  way.

A segment longer than ``P_cm``, or shorter without ``E``, is not stored. Its
number stays empty, as if the segment had been lost on the way, and its frame
is dropped and counted at the head by the rules below. The frame at the head
is sent to the framer when the head holds a segment with ``F``, every number
up to the lowest held ``E`` has arrived and no segment after the first has
``F``. The head then moves past that ``E``, so frames go out in sequence
order. A complete frame whose last segment has ``abort`` set, or whose body
is empty, is dropped and counted instead, and the head moves past its ``E``
in the same way.

The frame at the head is dropped:

- at once, when the head holds a segment without ``F``, or when every number
  from the head up to a later segment with ``F`` has arrived without an
  ``E``;
- at once, when a segment waits at the input as above;
- at once, when the frame at the head is not complete and the head is at or
  below the highest number discarded so far, or a number within 32 of the
  head was discarded, because a discarded segment never completes its
  frame;
- when the window has held a segment above a missing number for the
  programmed reorder time without moving.

A drop moves the head to the first of these that applies, and counts once as
HDO_REASM whatever it discards, unless the frame it drops was already counted
at a discard (below):

- one past the lowest held ``E``, when no number after the head, up to and
  including that ``E``, holds a segment with ``F``;
- the lowest later number that holds a segment with ``F``;
- one past the highest number held. The window is emptied and reassembly
  waits for a first segment.

Segments that stay held keep their places, and the reorder time starts again
whenever the head moves, so the next frame gets its own reorder time.

While reassembly waits for a first segment, which it also does after a core
reset, a segment with ``F`` becomes the head at place 0 if that place lies
within the free ring space. Any other segment is discarded. The repeat rule
above still applies, except after a core reset, when there is no head to
compare against. A segment that arrives far ahead of an empty window, for
instance after the far end lost or shed a run of packets, therefore starts a
new window at once.

Numbers below the first head taken after a core reset or an egress stop were
never judged. Until the head is 1024 or more past that first head, a segment
below it is therefore not a repeat. It belongs to a frame overtaken by a
later one, and is discarded and counted like a segment discarded while
reassembly waits for a first segment.

HDO_REASM counts a lost frame at the first event that loses it, once except
in the cases listed at the end of this section:

- every segment discarded, while reassembly waits for a first segment, for
  a full line queue or below the first head, unless it has no ``F`` and its number is the one
  after the last number dropped or discarded, with only repeats in between.
  Such a segment continues a frame already counted. The last number is the
  most recent one dropped or discarded, not the highest;
- every drop of the frame at the head, including a complete frame dropped
  for ``abort`` or an empty body, unless a segment of that frame was
  discarded before, or the head holds a segment without ``F`` whose number
  is the one after the last number dropped or discarded. That frame was
  counted before;
- every frame held when the egress timeline stops (below).

For the second rule, a segment of the dropped frame was discarded when a
discarded number lies among those the drop moves the head past, or, for a
drop that empties the window, within 32 numbers of the head. Reassembly
keeps every number discarded while the window holds segments, up to 64
ahead of the head, and the highest discarded number until the head passes
it. Nothing else counts as HDO_REASM. A frame whose segments
arrive in order therefore counts once however many of them are discarded.
So does the frame 500 ``F``, 501, 502 ``E`` arriving as 501, 500, 502 after
a core reset. A segment that is not stored is counted only through the drop
of its frame.

Three cases miscount:

- Reassembly cannot count a frame none of whose segments it saw, so a gap in
  the sequence numbers that the next segment jumps over (32 or more numbers
  ahead of an empty window) is not counted.
- When the ``E`` of one frame and the ``F`` of the next are both lost, the
  segments held on either side form one run, and the two frames count once.
- Segments discarded out of order while reassembly waits for a first segment
  count once for each break in their run. When the ``F`` segment 2812 of a
  frame is lost and 2814, 2813, 2815, 2816 and 2817 (``E``) arrive in that
  order, the frame counts three times.

A far end that restarts its sequence numbers within 1024 below the head loses
up to 1024 segments, counted as HDO_DUP, before its numbers pass the head
again. We accept this because a late repeat of a frame already sent must
never be sent twice.

Reassembly ring
^^^^^^^^^^^^^^^

The reassembly ring holds 16384 bytes. Frames handed to the line side keep
their bytes, together with the window space in front of each, until they are
sent, and L is that total. The window start is W bytes past the end of the
last frame handed over, and place ``n`` covers ``W + n*P_cm`` to
``W + (n+1)*P_cm``. A place lies within the free ring space when
``W + (n+1)*P_cm <= 16384 - L``. Whenever the head moves by ``m`` numbers and
segments stay held, the window start advances by ``m*P_cm``, so held
segments keep their addresses. When nothing stays held, W returns to zero.

A frame of ``k`` segments takes ``k*P_cm`` bytes of places. A commit is
refused (SCM_SEGS) when ``ceil(longest/P_cm)*P_cm`` exceeds 2048 bytes, so
that a frame can be taken while the one before it is still being sent.
Because ``P_cm`` is at least 64, this also keeps every frame within the 32
numbers of the window.

The line side makes two line bits per cycle, 0.25 bytes per cycle with flags
and stuffing. A map at B = 64 with basic frames of ``16*T/B`` cycles could
give 0.5, so a commit with egress enabled is refused (SCM_RATE) when its map
carries more than ``BF_CYCLES/4`` slow C&M bytes per hyperframe, which is
0.25 bytes per cycle at the programmed basic-frame period. Bytes Y at or
above T/8 are not counted, because they do not exist. The 0.134 bytes per
cycle of a map of 256 control words of 20 bytes at the 149.74-cycle basic
frame of 3.84 MHz is accepted.

The ring is sized in places for that rate with 40 us of delay variation and
a frame in assembly. The line side sends at the link's own HDLC rate and
cannot catch up after a late frame, so a frame delayed by t keeps the frames
behind it waiting for the line for about t. Both sides hold whole places: a
frame handed to the line keeps the unused end of its last place as the
window start of the next one, and frees it with that frame. In 40 us (23000
cycles) 0.25 bytes per cycle bring at most 5750 bytes of frames. A frame of
at least ``P_cm`` bytes takes less than twice its bytes in places, so L and
the window hold at most 11500 bytes of places for them, and with the 2048
bytes of the frame in assembly 13548, within the 16384 of the ring. Shorter
frames take a whole place each, which is the second limit below.

Two limits remain, and both come from the places rather than the ring size:

- The window has 32 numbers. Segments that arrive while a late one is
  missing must lie within 31 numbers of the head, so the segments sent in
  40 us must number 31 or fewer (at 0.25 bytes per cycle, ``P_cm`` of 186
  or more, and at 0.1 bytes per cycle, 75 or more). A segment beyond that waits
  and forces the drop of the frame at the head.
- Short frames take a whole place each. The window has
  ``floor((16384 - L)/P_cm)`` places, so frames held behind a late one are
  held only up to that count. With nothing on the line side this is 10
  places at ``P_cm`` 1500, and with a 2048-byte frame waiting for the line 9.
  Above 1.6 Mb/s two short frames (one flag, one body byte and the FCS, 32
  bits each) pass the line in 40 us, so at high rates a run of short frames
  behind a late segment can still drop the frame in progress.

Line queue and parser
^^^^^^^^^^^^^^^^^^^^^

The line side queues up to 32 complete frames that it has not started to
send. Reassembly never waits for it. A segment that would wait at the input
while the frame at the head is complete and those 32 frames are queued is
discarded and counted at once by the rules above, and its number stays
empty. The frames already complete are sent, and the frame of the discarded
segment is dropped without a second count as soon as it reaches the head.

The queue is sampled in the cycle in which the segment is judged, two cycles
after reassembly starts on its first word. If the line has started a frame
before that cycle, the segment waits for the head as above. If it starts one
in that cycle or later, the segment is still discarded.

Before the egress timeline starts nothing leaves the line side, so once 32
frames are queued and the window is full, every further segment of the link
is discarded and counted.

When a running egress timeline stops, because egress is disabled, the line
side and reassembly are emptied as soon as no segment is being taken: the
frame on the line is cut, and the line queue, the window and the ring are
cleared. The frame on the line, every queued frame and every frame held in
the window (each held segment with ``F``, and a run at the head without
``F``) count once each as HDO_REASM, one per cycle, while the input waits.
Line bytes of earlier frames that the builder had not yet taken are lost as
well, and those frames stay counted as HDO_FRAMES. Reassembly then waits for
a first segment as after a core reset, and the line starts again with
flags. No new segment is queued for a link whose egress is disabled, and a
timeline disabled before it starts clears nothing. Segments queued before
the stop are handled as given under the input queues below.

The first word of every segment is taken from the input queues (below)
within 256 cycles, whatever the line side does. The wait covers the
judgement and the head moves of a waiting segment, at most one per frame held
in the window. Only the input queues of the link wait for it.

Slow C&M input queues
^^^^^^^^^^^^^^^^^^^^^

The parser never waits for reassembly. Every link has one slow C&M input
queue per port, and the parser of a port writes the slow C&M segments of
each link into that link's queue of its port, one word per cycle as it
reads them. A slow C&M word at the parser output is taken in the cycle in
which it is shown, so the slow C&M path of a link holds a port's parser for
0 cycles, whatever the other links and the other port send.

The bound follows from the rates. A 25 Gb/s port brings at most 5.43 bytes
per cycle at 575 MHz, and the queue takes 8 bytes per cycle, so the write
side never has to stall. A stored frame takes up to 1536 bytes of the 4 KB
receive buffer, and the other 2560 bytes last 471 cycles of the line. Slow
C&M uses none of them.

Each queue has a data area of 512 words of 8 bytes and 64 segment entries.
The payload length of a segment is known at its first word, and the segment
needs ``n = max(1, ceil(len/8))`` words. At the first word the queue
decides:

- Fewer than 48 entries are queued and the data area has ``n`` free words:
  the segment is queued whole.
- Otherwise, fewer than 64 entries are queued: only its header (sequence
  number, F, E, abort, last_bits and payload length) is queued, marked as
  cut. Its words are read and thrown away.
- Otherwise the segment is lost at the queue.

An entry leaves the queue when the arbiter starts to read it, and its words
are freed as they are read. The arbiter reads into a four-word output FIFO,
so it runs at most four words ahead of reassembly. The two queues of a link are read by a round-robin
arbiter that alternates between them per segment, so a segment is never
interleaved with another. A cut segment reaches reassembly as its header
alone.

Reassembly takes the first word of a segment ``n`` words long ``n + 4``
cycles after the first word of the segment before it, plus 2 cycles for
every head move in between. Within the limits of the reassembly ring and
window no segment waits at the input, so in sequence order a segment with
``E`` takes ``n + 6`` cycles and any other ``n + 4``.

Cut and lost segments
^^^^^^^^^^^^^^^^^^^^^

A cut segment is judged like any other. A cut segment longer than ``P_cm``,
or shorter without ``E``, is handled as a segment of that length and is not
stored. Any other cut segment that would be stored or would wait at the
input is discarded and counted like a segment discarded for a full line
queue. Its number is recorded, so its frame is counted once by the rules
above. A cut repeat counts as HDO_DUP, and a cut segment that arrives while
reassembly waits for a first segment, or below the first head, is
discarded and counted as such a segment is.

A segment lost at the queue never reaches reassembly. It counts once as
HDO_REASM, also when both ports of a link lose one in the same cycle and
reassembly counts in that cycle as well. Because reassembly does not know its
number, a frame counts once for each of its lost segments and can count
again when reassembly drops it, and a lost repeat counts as well. HDO_REASM
therefore counts every lost frame at least once, and more than once only
after a queue has run out of entries.

Queue sizing
^^^^^^^^^^^^

The queues are sized for the slow C&M that 40 us of delay variation can
bunch, which the ring sizing puts at 5750 bytes of one link.

- A segment at ``P_cm`` 1500 needs 188 words, and reassembly serves one in
  194 cycles. Its wire time is 285 cycles.
- With one port, the wire time of a segment, at least
  ``(8n + 42)/5.43`` cycles for ``n`` words (25 header bytes, the FCS, the
  preamble and gap, and at least ``8n - 7`` payload bytes), is longer than
  ``n + 6``, so the queue never holds more than the segment being read and
  the one arriving.
- With both ports at their line rate and every segment at 188 words, each
  queue is served once in 388 cycles and fed once in 285. The fifth segment
  of a port is the first one that can be cut. That is 12 KB of one link's
  slow C&M, twice what 40 us can bunch.
- The line queue holds 32 frames and the window 32 numbers, so reassembly
  cannot keep more than 64 segments of a bunch. The 48 whole entries cover
  that for one port, and the 16 more entries for cut headers keep the count
  exact for another 247 cycles of the shortest packets (84 wire bytes,
  15.5 cycles).

Resets and egress stop
^^^^^^^^^^^^^^^^^^^^^^

A core reset empties the queues. An APB reset does not touch them.

When the egress timeline stops, the queues keep their segments. Every
segment that reassembly reads from the stop until the first cycle in which
both queues of the link are empty is discarded and counted like a cut
segment of a correct length, so it never reaches the framer after a
restart. The
clear of the window also makes the number after the highest held number
the last number dropped, so a segment that continues a frame counted at
the stop does not count again. Segments that arrive after the queues were
empty are judged as after a core reset.

Reassembly judges and places segments with the ``P_cm`` of the builder's
bank, which changes at egress label h. A segment queued before a commit
that changes ``P_cm`` can therefore be judged with the new value, and frames
held across such a commit can be sent with wrong bytes. Software changes
``P_cm`` only while egress is disabled.

Fast C&M flow
~~~~~~~~~~~~~

The framer's frame is sent as it is, with the addresses and type copied, zero
padding to 60 bytes and a CRC-32 FCS added, and no RoE header. Toward the
framer the FCS is checked and removed, and the frame is delivered with the
zero padding it had on the wire, because its original length is not carried.
Both directions are policed by a token bucket per link. A received frame
that no link matches as RoE (see the demapper rules) goes to the
lowest-numbered link with egress enabled whose fast C&M address equals the
frame's source address under the link's mask. The EtherType is not looked at
for this match.

Toward Ethernet the bucket fills at the FCM_POL_ING rate and is capped at
the FCM_POL_ING burst, both counted in bytes. Both fields come from the
ingress bank, which changes at the activation label h. A frame is judged at
its last byte against its length with padding and FCS. It is admitted, and
that many tokens are taken, only when both the bucket and the burst are at
least that length, so no frame longer than the burst in force is ever
admitted. Otherwise the frame is dropped whole, takes no tokens and counts
in LINK_CNT 9 (FCI_POLICE), and the next frame is judged on its own. A frame
of more than 1514 bytes from the framer is dropped before the policer.

Demapper rules
--------------

Classification. A received frame is matched against the links that have
egress enabled in their active bank. A link matches it as RoE when the
destination address is the link's local MAC and the EtherType the link's RoE
EtherType. If several links match, the frame goes to the lowest-numbered one
and is judged against that link alone. The link takes it when ``ver`` is
zero, ``pkt_type`` is 0x00 or the link's AxC type, and its ``flow_id`` is
valid in the link's received flow map and names a local flow of the same
kind. An AxC packet must also hold the payload length of its container (see
the bank rule below). A VSD or Ctrl_AxC packet must hold ``K_hf*V`` bytes
with segment index 0 when V is 1500 or less, and ``min(SEG, V - s*SEG)``
bytes when V is above 1500 and its segment s starts inside V, taking
``K_hf``, V and SEG of the same bank. A flow with V or ``K_hf`` at zero, or
with SEG at zero and V above 1500, takes no packet. A configuration with
``K_hf*V`` above 1500 therefore loses every packet, which the packetizer
closes at 1500 bytes. A frame that fails any of these checks is counted as a
bad header (RX_BAD_HDR), also when another matching link would have taken
it. A frame that matches no link as RoE is offered to fast C&M, and a frame
that fast C&M does not take either is counted as unknown. Bad headers and
unknown frames are dropped, and a frame that is dropped never touches flow
state. A RoE match always wins over a fast C&M match, so a frame with the
local MAC and RoE EtherType of a link never reaches the framer as fast C&M,
whatever its source address.

Software must give every link with egress enabled its own pair of local MAC
and RoE EtherType. Links that share a pair cannot split the flow_ids between
them. Every frame of the pair goes to the lowest-numbered of them, and those
whose flow_id is not valid there count RX_BAD_HDR.

Bank for the length check. ``N_bf``, ``N_c``, ``K_hf``, V and SEG are taken from the pending bank
while a commit of the link is under way (BUSY) and the packet's first basic
frame lies in hyperframe h or later, and from the active bank otherwise.
Before BUSY rises, every packet is checked against the active bank, also one
at or after h. After the commit completes, every packet is checked against
the new active bank, also one before h, so a late packet of a container
whose length changed counts RX_BAD_HDR and is not counted as late. The
software rule that keeps packets of h from arriving before BUSY rises is
given under configuration and commit.

Position of a packet. The HFN and X (or segment) come from the extended
header. The BFN is the one of ``b-1``, ``b`` and ``b+1`` (modulo 4096) that
puts the packet nearest the reader's position, b being the reader's BFN. A
T=1 packet's timestamp is its position, and a disagreement with the header
fields counts an alignment error. ``S`` must agree with the position, or an
alignment error is counted. The packet is still used.

Sequence accounting counts only. Per flow the highest sequence number is
kept. A number more than one ahead counts a gap, and a number not ahead
counts an out-of-order arrival. No packet is dropped for its sequence
number. T=1 packets do no sequence accounting.

Playout window. Each link's reader has fetched up to its furthest position
f. An AxC packet is accepted when its first basic frame lies strictly after
f and its last before ``f + D``, D being the link's window in basic frames.
A packet outside that range is dropped and counted as late or early. A
packet whose basic frames already hold data of this lap is a duplicate,
dropped and counted. Control flows follow the same rules per hyperframe.

Playout rate. Each link's playout buffer takes packets of one link at one
port's line rate, back to back, with payloads of 256 bytes or more and with
the reader running, so a burst released at port rate is not dropped for the
playout buffer's sake. A packet with more than about 200 slots is written
at four slots per cycle and can fall behind a port.

Playout. The reader takes every basic frame and control word when its egress
label comes up. Data that is missing is played as zeros and counted once as
lost, and a slot is emptied as it is read, so data is never played twice.

Egress timeline
---------------

Each link runs one egress label count. It starts in one of two modes:

- Local: at the first ingress hyperframe start after egress is enabled, with
  label h, the builder waits the programmed number of core cycles and then
  shows label h, X 0, offset 0, as its first beat. After a commit that
  enables egress at h, that start is the ingress hyperframe start of h + 1.
- Timed: the builder shows the programmed label (BFN, HFN, X 0) as its first
  beat at the first pull where ``tod`` is at or after the programmed start
  time.

From then on the label of each beat is the next one in order: X wraps into
HFN, HFN wraps at 150 into BFN and BFN wraps at 4096. An egress beat with
label e carries the source data of label e. The sync word, HFN and BFN bytes
are synthesized from the label and the programmed sync word. VSD and
Ctrl_AxC of hyperframe e are those of source hyperframe ``e - L``, L being
the link's control lag, because their packets fill over whole hyperframes.
Fast C&M and unmapped control bytes are zero, and so are IQ bits outside
every enabled container. Software restarts the timeline by disabling and
enabling egress. When a commit disables egress at h, up to four beats of
label h that were already queued can still be shown.

Scheduler
---------

Each port sends the AxC packets of the links it carries in close order. The
scheduler stamps every AxC descriptor with the core cycle in which the
packetizer hands it over. The packets of one link leave in the order of
their stamps, whatever their flows. Among the links of the port, the one
whose oldest packet has waited longest goes first, and the lower link goes
first when two have waited equally long.

Control frames (flows 32 to 35) are served in three classes around AxC. In
order of priority a port takes:

#. a control frame that holds tokens from its guaranteed-rate bucket and
   that the guard has let go at its maximum wait although an AxC packet is
   queued or due (a released frame, see the guard band);
#. the next AxC packet in close order;
#. any other control frame that the guard lets go and that holds tokens;
#. a control frame without tokens that the guard lets go.

Within each control class links and then flows take turns. AxC flows have no
bucket in this choice. A control frame of the last two classes is taken in
any cycle in which no AxC packet can be taken. This includes the few cycles
in which the port waits for the link with the oldest packet, after a take
of that link or while its frames are handed back by the other port.

The guaranteed rate of an AxC flow follows from close order and the commit
check. The check admits a placement only when every link's run fits in its
packet period and the free time leaves the gaps that the guard needs (see
the port gap check in the register chapter). In close order an AxC packet
waits only for the AxC packets of its port that closed before it and for at
most one non-AxC frame that the guard let start. On a port that the check
covers every AxC packet therefore leaves within a bounded time of its close,
and each AxC flow sends all the packets it closes.

The age of a packet counts from its stamp and stops at 65,535 cycles. A
packet whose own stamp lies 65,536 or more cycles back when it becomes the
oldest of its link gets a smaller age than its true wait, and the order
between its link and the others is then free until it leaves. The order is
still total, so some link always goes first.

Close order holds through the other operations of the scheduler:

- A port that fails hands its frames back (see Ethernet ports). A requeued
  AxC packet keeps its stamp and goes back ahead of the other packets of its
  link, so the port that takes the link over serves it in close order with
  its own links. The frame that the takeover port had already picked when
  the link arrived may leave before it.
- The queued frames of a shed link are dropped, and the order in which they
  are dropped is free.
- A commit, a change of a link's container table and an ingress disable
  leave queued packets in place, and they leave in close order.
- A core reset empties every queue. An APB reset does not touch the
  scheduler.

A port can carry more traffic than its rate, for instance four links after
a failover without shedding. Control frames then still leave, because a
frame that has waited its maximum wait goes ahead of AxC whenever its flow
holds tokens. Each control flow sends up to one frame per maximum wait,
within its guaranteed rate. AxC packets take the rest of the port in close
order, packets that find no page count PKT_NOPAGE, and no AxC flow keeps a
guaranteed rate on such a port.

Guard band
~~~~~~~~~~

The port time of a frame is ``C = ceil((n + 20)/8) * R`` cycles, n being its
length in bytes with the FCS, 20 the preamble and gap, and ``R`` the port's
PORT_RATE divided by 256. A non-AxC frame (flows 32 to 35) with port time C
is taken only when both of these hold for its port:

- no AxC descriptor of a link carried by the port is queued, and
- no AxC close of a link carried by the port is due within ``C - S`` cycles.

The links carried by a port are those that PORT_STATUS shows on it, except
shed links. A frame that has been held for its flow's maximum wait is let
go, and the class order above decides when it is taken. The maximum wait counts the cycles in which the guard holds the
frame at the head of its flow, and restarts when the head changes or the
flow's queue empties. Whatever the maximum wait, a frame is also held in the
first four cycles after it reaches the head of an empty flow and in the
first four cycles after its link moves to another port, because the guard
needs them to evaluate it. These cycles count toward the wait. The maximum
wait is taken from the ingress bank of the link, which changes at the
activation label h. The scheduler registers the
bank at its input, so its maximum wait, token rates and port choice follow a
bank change one cycle after the tracker makes it.

TX_HELD of a port counts a non-AxC frame once, when that port takes it while
at least one of the two conditions above fails, which is only possible once
its wait has reached the maximum. A frame that the guard held for a while and
that is then taken because both conditions hold does not count. With a
maximum wait of zero, every non-AxC frame that the port takes while at least
one condition fails counts.

The guard slack is ``S = max(0, A - D)``. A is the allowed AxC wait, set in
GUARD. D is the close-to-port pipeline depth, 48 cycles: an AxC packet shows
its first beat at ``tx_tvalid`` at most 48 cycles after the ingress beat that
completes its last basic frame is taken, when it waits for nothing in the
scheduler. A packet that becomes due while a non-AxC frame started under this
rule is on the wire waits at most S cycles for it, so its first beat leaves
within ``A`` cycles of that ingress beat. AxC packets that fall due together
also wait for each other. In close order a packet waits only for the packets
of its port that were stamped before it, on its own link and on the others.
Software sets A to 200 less the longest such wait W on the port and less
one beat interval of the framer (the close estimate below), rounded down,
which keeps the ingress-to-wire target of 200 cycles beyond the packet fill
time. W is counted from the close of each packet, the ingress beat that
carries the last byte of its container in its last basic frame, and not
from the phase alone, because containers of one phase close at different
beats. The register chapter gives the placement rule and a worked example.
MAC backpressure is not part of the budget.

Close estimate. The scheduler knows when a link's next AxC packet closes only
through the count ``k`` of basic frames until that close, which the gather
publishes (256 when no AxC packet is open). It counts the cycles ``t`` since
``k`` last changed and takes the close as due in ``max(0, k*BF - t)`` cycles,
BF being BF_CYCLES divided by 256. The close is taken as due at once in two
more cases:

- for 64 cycles after ``k`` leaves the value 1, because a packet has just
  closed and its descriptor reaches the queue about 20 cycles later;
- while ``k`` is 1 and ``t`` is at least BF, which happens when another
  packet of the link is one basic frame from its close at the same boundary.

The estimate follows the beat rhythm of the framer. A framer that delivers a
link's beats unevenly moves its closes by up to one beat interval against the
estimate, and A must leave room for that. A framer that sends each basic
frame's beats on consecutive cycles moves them by up to the rest of the
period, 110 cycles at T = 160 and B = 64, which no A covers.

Placement and the port gap
~~~~~~~~~~~~~~~~~~~~~~~~~~

A long non-AxC frame can only leave in a stretch of the port without AxC
closes. Software places each link's containers so that their packets fall
due back to back in a run, which leaves the rest of the packet period free.
A commit is refused with reason PORT_GAP when the port could be left without
a gap of ``C_max - S`` (see the port gap check in the register chapter).
Every enabled non-AxC flow needs a maximum wait of at least one packet
period, and of m periods when m flows on the port have frames longer than
S, so that a held frame reaches a gap before it is forced out. The check
refuses a shorter one.

The check does not know how the packet grids of different links lie against
each other. Each link counts its grid from its own origin, and
each framer has its own timing, so the runs of two links can meet anywhere.
The check therefore takes the worst placement: the runs of the links on a
port may split the free time into as many gaps as there are runs. For the
same reason the latency budget holds between links only when their framers
are aligned and software has placed their runs apart, or when A allows for a
packet waiting behind the run of another link.

As an example, take two 1200-bit containers on each of two links on a 25 Gb/s
port (PORT_RATE 377, R = 1.473), N_bf = 10 and BF = 149.74 cycles. Each
packet carries 1500 bytes and takes 285.7 cycles on the port, and the period
is 1497.4 cycles. With phases 0 and 2 on each link, each run is charged
585.2 cycles and the free time is 327.0 cycles. The longest non-AxC frame
(here a 1529-byte VSD segment, 285.7 cycles) with A = 200 and S = 152 needs
gaps of 133.7 cycles, and two of them fit, so the commit is accepted. If the framers are
aligned and the second link uses phases 4 and 6, the beat that closes
container 0 of link 1 comes 232.1 cycles after the one that closes container
1 of link 0, whose packet takes 285.7 cycles of port time. A packet can
therefore wait 53.6 cycles for another, and the GUARD rule of the register
chapter gives A = 142. At A = 200 a packet can leave up to 257.3 cycles
after its close, so this placement breaks the GUARD rule and misses the
target (``load_example_n10``).

At A = 142 the slack S is 94 cycles, and the VSD segment needs gaps of
191.7 cycles. Two of them do not fit into the free time of 327.0 cycles,
and no placement of these containers leaves more than 351.7 cycles (both
packets of a link on one phase), so the second link is refused with
PORT_GAP (``load_example_n10_rule``). With non-AxC frames of at most 1372
bytes the two gaps fit at A = 142. ``load_example_n10_short`` runs this
placement at A = 142 with 1229-byte VSD segments and 1218-byte fast C&M
frames.

If the framers are not aligned, a packet can wait up to one run (585.2
cycles) behind the other link, and the target cannot be met with packets
this long.

A non-AxC frame that does not fit into any gap is forced out by its maximum
wait, and AxC packets behind it can then miss the latency target. This
happens with more non-AxC traffic than one frame per gap, and on a port that
has taken over links after a failover, because the check covers only the
links of each primary port.

Buffer limits and drops
-----------------------

Three buffers of each link can run out: the TX packet buffer of the
packetizer, the fast C&M FIFO toward the framer and the builder's frame
slots. Each drop or starved beat is counted once, in the link counter named
below.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Size per link
     - Unit of count
     - Counter
   * - TX packet buffer
     - 256 pages of 256 bytes (64 KB)
     - packet
     - PKT_NOPAGE, PKT_CAP
   * - fast C&M FIFO toward the framer
     - 2048 bytes (256 words of 8 bytes) and at most 4 frames
     - frame
     - FCO_OVERFLOW
   * - builder beat queue
     - 4 beats ahead of ``fo_ready``
     - beat
     - BLD_UNDERRUN

TX packet buffer
~~~~~~~~~~~~~~~~

Every packet the link sends, AxC, VSD, Ctrl_AxC, slow C&M and fast C&M
alike, is written into the link's TX buffer before the scheduler may send
it. A packet of n bytes takes ``ceil(n/256)`` pages, where n counts the
bytes the buffer holds:

- AxC: 24 header bytes and the payload, without pad and FCS;
- VSD, Ctrl_AxC and slow C&M: 25 bytes (header and subtype) and the
  payload, without pad and FCS;
- fast C&M: ``max(60, L) + 4`` bytes, L being the length of the frame as the
  framer delivered it, because the bridge adds the pad and the FCS before
  the buffer.

A fast C&M frame of 252 bytes from the framer therefore takes one page and
one of 253 bytes takes two.

The packet takes its first page with its first bytes and one more page each
time its next bytes do not fit the page it is filling. The pages of a packet
go back after the MAC has taken the last beat of its frame, after the
scheduler drops its frame from the queue of a shed link, or after the packet
is dropped. They reach the pool one page per core cycle. The number of cycles
until a page is back in the pool is not specified, because the frames of
both ports and the dropped packets of the link share that return path. A
page request fails as PKT_NOPAGE exactly when the pool has no page in the
cycle of the request, and pages still on their way back are not in the pool.
A packet still queued, or shown at ``tx_tvalid`` and not yet taken, keeps
all of its pages. The pages held by a flow are the pages of its packets that
are being written, queued or on the port and not yet returned.

When a packet asks for a page, it is dropped if:

- no page of the pool is free, counted as PKT_NOPAGE;
- otherwise, its flow has a nonzero page cap and already holds that many
  pages or more, counted as PKT_CAP.

The page cap is FLOW word 0 bits [16:8] in the bank that was in force when
the packet opened. Zero means no cap, and a cap above 256 never bites.

The dropped packet is the one asking. Packets queued before it are kept, and
the next packet of the flow is judged again when it asks for its first
page. A packet refused a later page is dropped whole and gives back the
pages it already took. Every dropped packet counts once, when its last byte
has been taken from the mapper, whichever page request failed, and also
counts in the flow's per-flow TX_DROP counter (code 1). It still uses its
sequence number, so the far end sees a gap. PKT_NOPAGE wins over PKT_CAP,
and both win over PKT_SHED.

A packet of a shed link still asks for pages while it is written. At its
close it is dropped, counts PKT_SHED and gives its pages back, unless a page
request has already failed, in which case it counts PKT_NOPAGE or PKT_CAP
instead. While the queued frames of a newly shed link drain, a packet of
that link can therefore count PKT_NOPAGE or PKT_SHED (see requests that
meet).

A packet above six pages (1536 bytes) would also be dropped as PKT_NOPAGE.
The commit rules (12000 bits of AxC payload, 1500 bytes of control payload)
and the 1514-byte limit on framer fast C&M frames (1518 bytes in the buffer)
keep every packet below it, so this cannot be reached from the ports.

Examples a testbench can drive:

- A cap of 1 on an AxC flow whose payload is 233 bytes or more (two pages)
  drops every packet of that flow at its second page, so PKT_CAP counts
  every packet the flow closes.
- With ``tx_tready`` held low on the link's port and PORT_STALL zero (no
  stall limit), nothing leaves and pages are not returned. With one-page
  packets (payload up to 232 bytes for AxC, framer frames up to 252 bytes
  for fast C&M) and no caps, the first 256 packets of the link are kept,
  including the frame shown at ``tx_tvalid``, and every later packet counts
  PKT_NOPAGE until ``tx_tready`` rises.

Fast C&M toward the framer
~~~~~~~~~~~~~~~~~~~~~~~~~~

A fast C&M frame taken from Ethernet enters the link's FIFO as it was
received, with pad and FCS. A frame of n bytes occupies ``ceil(n/8)`` of the
256 words. The output stage reads words ahead of ``fco_data`` into a queue of
4 words, and a word returns to the FIFO as soon as it is read. A word is read
whenever that queue holds fewer than 4 words, counting the one being read,
except that reading stops at the end of each frame until the last data byte
of that frame has been passed on. The frame being delivered therefore frees
up to 4 words (32 bytes) before ``fco_ready`` takes anything.

Each frame is judged once, in the cycle its last byte is written, in this
order:

#. Tokens. The bucket fills at the FCM_POL_EGR rate and is capped at the
   FCM_POL_EGR burst, both from the bank the builder is using (it changes
   at egress label h), and starts empty after a core reset. A frame with
   more bytes (n, with FCS) than the bucket holds, or than the burst in
   force, is dropped and counted as FCO_POLICE, and takes no tokens.
#. Room. A frame is dropped and counted as FCO_OVERFLOW, and takes no
   tokens, if 4 frames are queued in that cycle, or if no free word was left
   for one of its words when it was written.
#. Otherwise the frame is queued and takes n tokens.

Frames already queued are never dropped. A frame counts as queued until the
cycle in which its last word is read out of the FIFO, and that read can fall
anywhere in the delivery of the frame's last 32 bytes (with FCS), so the
exact cycle is not specified. A queued frame counts FCO_FRAMES when its last
byte is taken at ``fco``.

The bucket is clipped to a lowered burst only one cycle after the builder
changes bank. Because the frame is also compared with the burst in force, a
frame judged in the cycle of the change is dropped when it is longer than the
new burst, so no frame longer than the burst in force is ever queued.

With ``fco_ready`` held low and enough tokens, for instance:

- 64-byte frames: four are kept and every later one counts FCO_OVERFLOW;
- 600-byte frames (75 words): three are kept, the fourth finds 35 free words
  and counts FCO_OVERFLOW;
- 1518-byte frames (190 words): one is kept, the second finds 70 free words
  and counts FCO_OVERFLOW.

Frames do not reach this policer with the spacing that the far end's
FCM_POL_ING policer gave them. The far end's scheduler can hold a fast C&M
frame up to its maximum wait while the frames behind it queue, and then send
them back to back, and the network adds its own delay variation. To pass
every frame that the far end admitted, FCM_POL_EGR needs a rate at least
that of the far end's FCM_POL_ING and a burst of at least ``B + r*V`` bytes,
and the bucket must have filled since the core reset. B and r are the far
end's FCM_POL_ING burst and rate in bytes per cycle, and V is the largest
difference in core cycles between the delays of two frames of the link from
the far end's policer to this one. With a smaller burst, frames released
together after a hold can count FCO_POLICE although the far end admitted
them. At a rate near one byte per cycle, a maximum wait of 40,000 cycles
alone needs a burst above 40,000 bytes.

The bridge checks the CRC-32 of every frame at the output stage and counts
FCO_CRC, with ``fco_error`` on the last byte, when it is wrong. It also drops
and counts a frame shorter than 5 bytes. Neither can be reached from the
ports. The FCS that the bridge checks is the Ethernet FCS of the received
frame, because a fast C&M frame carries no CRC of its own, and the parser
has already dropped every frame with a wrong FCS (RX_CRC) or shorter than 64
bytes (RX_MAC_ERR). FCO_CRC and ``fco_error`` therefore stay zero unless data
is corrupted inside the block.

Builder underrun
~~~~~~~~~~~~~~~~

The builder assembles each basic frame of the egress timeline in one of four
frame slots, reading the playout buffer and the scatter, and queues beats up
to 4 ahead of ``fo_ready``. Before the timeline starts it queues only beats
of assembled basic frames. Once it has started, it queues the next beat
whenever the queue has room. A beat whose basic frame, or either basic frame
of a beat that spans two, is not assembled when it is queued is queued with
every lane zero, including the sync word, HFN and BFN bytes, and with the
correct sideband.

BLD_UNDERRUN counts one for every such beat taken with ``fo_ready``. A
starved basic frame therefore counts once per beat that carries a byte of
it, which is ``16*T/B`` counts when B divides 16T and no beat spans two
basic frames. The bytes of a neighbouring basic frame in a shared beat are
zero as well and are not counted elsewhere. Beats that were played as zeros
because the playout buffer had no data for them are not underruns. They are
counted as lost per flow.

Underruns can be reached from the ports in two ways:

- The playout buffer answers no read while it clears its validity RAM after
  a core reset (32768 cycles). An egress timeline that starts in that time
  underruns until the clearing has ended.
- A framer that pulls faster than the link's basic-frame rate can starve the
  builder. The number of underruns then depends on the builder pipeline and
  is not specified. The top-level tests pull at the basic-frame rate and see
  none.

A counted beat is all zero, and a beat that is not counted carries its
assembled data. A testbench can therefore check BLD_UNDERRUN against the
number of taken beats that are all zero where its model expects a nonzero
byte, provided every expected beat holds one and no playout data is lost
(nonzero IQ in every beat, for instance).

Configuration and commit
------------------------

Per-link configuration and tables have an active and a pending bank.
Software writes the pending bank and commits with an activation label h.
The mapper side switches at its hyperframe start with label h, or, when the
tracker is waiting after a resynchronization as h passes, at the hyperframe
where it takes data again. While the
commit is under way (BUSY), the parser and playout writer choose the bank per
packet, by whether its position is before or after h. Before BUSY rises and
after the commit completes they use the active bank for every packet. A
packet that starts before h and reaches it is written whole when the fields
that place it agree in both banks:

- an AxC packet, when its flow has the same enable, ``N_c`` and ring base;
- a VSD or Ctrl_AxC packet, when its flow has the same enable, K_hf, V, ring
  base and RING_HF, and the link has the same L.

Otherwise its slots from h on are left invalid, and those positions play as
zeros and count as lost. At the mapper a VSD or Ctrl_AxC packet that is open
at h is completed with the bytes of h, taken with the map of the new bank,
and keeps the length ``K_hf*V`` and the header of the bank it opened in. The
builder switches AxC at egress label h and VSD and Ctrl_AxC at ``h + L``.
The commit completes when both sides have switched. The register chapter
gives the commit rules and the reasons a commit is refused.

The LABEL check only asks for h to be ahead of ING_HF and EGR_HF, so a
commit can be accepted after packets of h have already arrived. Packets can
arrive up to D basic frames before they are played, so software must write
COMMIT while EGR_HF is more than ``ceil(D/256) + 1`` hyperframes before h,
and the far end must not send packets of h before that. Until the commit
completes, old-bank packets are still written into the rings of the active
bank, so software must not place a ring of the pending bank over a ring that
another flow uses in the active bank while egress runs. The RING check
looks at the pending bank alone. Software changes L only while egress is
disabled, because the control reader does not follow a change of L. If software commits
later, packets at or after h that arrive before BUSY rises are judged by the
active bank. A packet of a container whose length changed counts RX_BAD_HDR
and is dropped, and its positions are played as zeros and counted as lost.
A packet of a container whose length did not change is placed by the active
bank, and which of its samples are then played is not specified. The
hardware does not refuse such a commit, which is a known issue.

A commit that keeps ``N_bf`` keeps the origin of the packet grid and of the
method 1 blocks. A container that it keeps loses nothing at h when the far
end writes its packet that reaches h whole (above). A container that
it changes loses its packet that is open at h, up to ``N_bf - 1`` basic
frames before h, and the basic frames of h before its first new boundary.
The far end counts the discarded packet as a gap and every missing basic
frame as a lost position. A commit that disables ingress discards every
open packet at h. A commit that changes ``N_bf`` sets a new origin at h, so
every enabled container loses its open packet, and a method 1 block of more
than 256 basic frames then counts from h.
Software chooses the h of such a commit a whole number of blocks after the
previous origin, or the block stuffing moves against the source's blocks.
The hardware does not check this.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - both parsers on one flow's state in the same cycle
     - served one packet at a time, the order between the ports is free;
       counters are exact in either order
   * - both parsers with packets for one link
     - the link takes whole packets in turn, the order between the ports is
       free, and the playout buffer handles them in the order taken
   * - two copies of one packet back to back, both in the window
     - the first is written and the second is dropped and counted as a
       duplicate, also while the first is still being written
   * - two packets whose data share one 64-bit word of the playout RAM
     - both keep all of their bits, in either order
   * - playout writer and reader on one slot
     - a packet is judged against f when it is decided, at most the stream
       and close of the packet before it plus ten cycles after its last word
       reaches the playout buffer (about 300 cycles at 1500 bytes), and an
       AxC packet whose first slot is empty is judged again against f at its
       validity read, so a duplicate is counted either DUP or LATE; if the
       reader fetches one of its positions between the decision and the
       packet's last validity write, the packet is accepted (not counted
       late), that position is played as zeros and counted lost, and the
       packet's data for it is never played
   * - APB write and commit on one table
     - while a commit of the link is under way its pending bank is locked and
       the write ends with ``pslverr``; a write before the commit is in the
       committed bank
   * - counter increment and APB read of the counter
     - the read returns the value before that cycle's increment, and the
       increment is kept
   * - both port engines freeing pages of one link
     - both chains are freed, in a free order
   * - a descriptor requeued by a failed port and a new one of its flow
     - the requeued descriptor goes ahead of the new one
   * - AxC packets of two links on one port stamped in the same cycle
     - the packet of the lower link is taken first
   * - the last byte of a fast C&M frame written into the FIFO toward the
       framer while 4 frames are queued and the head frame is being
       delivered
     - the frame is kept or counted FCO_OVERFLOW, free from the start of the
       head frame's last 32 bytes (with FCS) until the head frame's last
       byte is taken at ``fco``; before that window it is dropped, and after
       it the head frame no longer counts as queued
   * - a page request of a link while pages of that link are on their way
       back to the pool
     - the request is served if a page has reached the pool by the cycle of
       the request and counts PKT_NOPAGE otherwise; which one is free until
       every page on its way back has returned, and this includes the drain
       of a newly shed link, where the packet counts PKT_NOPAGE or PKT_SHED

Registers
---------

.. include:: registers.rst
