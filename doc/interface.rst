Interface specification
=======================

This chapter is what an integrator and a testbench see of ``cj_roe_top``:
its ports and their timing, the frames it sends and accepts, the rules that
decide what reaches each framer, and the registers. The internal design is in
``architecture.rst``.

Clocks and resets
-----------------

Every port except APB is synchronous to ``clk``. APB is synchronous to
``pclk``. The two clocks are unrelated.

``rst_n`` (core) and ``presetn`` (APB) are active low, asserted
asynchronously and released inside the block through two-flop reset
synchronizers, so the block leaves reset two cycles of its clock after the
input rises.

Core reset alone:

- All datapath state, tables, configuration banks and counters return to
  zero. The egress timelines stop and every port is idle.
- While the core is in reset, ``rx_tready``, ``tx_tvalid``, ``fo_valid`` and
  ``fco_valid`` are low, framer ingress beats and fast C&M ingress bytes are
  ignored, and an APB access completes in its first access cycle with
  ``pslverr`` high and ``prdata`` zero.
- The core leaves reset on the second rising edge of ``clk`` after ``rst_n``
  rises. ``rx_tready`` is registered and rises one cycle later, and from that
  cycle framer and fast C&M inputs are taken as in normal operation.
- The core then clears its RAMs. The register unit clears the per-flow
  counters for 4096 cycles, and an APB access in that time completes with
  ``pslverr`` high and ``prdata`` zero, the first access after reset
  included. The playout buffer clears its validity RAM for 32768 cycles and
  takes no packet until then, so received frames wait in the receive buffer
  and are dropped and counted once it is full.

APB reset alone:

- Only the ``pclk`` side of the APB bridge resets. Configuration, tables and
  counters are kept and traffic is not disturbed.
- A core-side access already under way completes inside the core (a write
  takes effect) and its answer is dropped. The first access after
  ``presetn`` rises is answered with its own data.
- An access that ``presetn`` cuts before the core has taken its request is
  carried out once or not at all, with its own address and data.
- The APB side cannot tell a core in reset from a core that has not yet seen
  the end of the APB reset. If the core is in reset or clearing its counters
  when ``presetn`` rises, the first access waits with ``pready`` low until the
  core has finished clearing, and is then answered with its own data. Later
  accesses follow the core reset rules above.

Ports
-----

Link ``L`` (0 to 3) uses slice ``L`` of every link vector, for instance
``fi_data[64L+63:64L]``. Port ``P`` (0 or 1) uses slice ``P`` of every port
vector.

.. list-table::
   :header-rows: 1

   * - Port
     - Width per link or port
     - Direction
     - Meaning
   * - ``fi_valid``
     - 1
     - in
     - framer ingress beat valid, push only
   * - ``fi_data``
     - 64
     - in
     - beat bytes, byte ``j`` at ``[8j+7:8j]``, B/8 bytes valid from lane 0
   * - ``fi_hfn``
     - 8
     - in
     - HFN (Z) of the beat's first byte, 0 to 149
   * - ``fi_bf``
     - 8
     - in
     - basic frame number (X) of the beat's first byte
   * - ``fi_offset``
     - 9
     - in
     - byte offset of the beat's first byte in its basic frame
   * - ``fo_ready``
     - 1
     - in
     - framer egress pull
   * - ``fo_valid``, ``fo_data``, ``fo_hfn``, ``fo_bf``, ``fo_offset``
     - 1, 64, 8, 8, 9
     - out
     - framer egress beat and its position
   * - ``fci_valid``, ``fci_data``, ``fci_last``, ``fci_error``
     - 1, 8, 1, 1
     - in
     - fast C&M frame bytes from the framer, push only
   * - ``fco_valid``, ``fco_ready``, ``fco_data``, ``fco_last``, ``fco_error``
     - 1, 1 (in), 8, 1, 1
     - out
     - fast C&M frame bytes to the framer
   * - ``tx_tdata``, ``tx_tkeep``, ``tx_tlast``, ``tx_tuser``, ``tx_tvalid``
     - 64, 8, 1, 1, 1
     - out
     - AXI4-Stream toward the MAC, ``tx_tuser`` marks an aborted frame
   * - ``tx_tready``
     - 1
     - in
     - MAC accepts the beat
   * - ``rx_tdata``, ``rx_tkeep``, ``rx_tlast``, ``rx_tuser``, ``rx_tvalid``
     - 64, 8, 1, 1, 1
     - in
     - AXI4-Stream from the MAC, ``rx_tuser`` marks a MAC-detected error
   * - ``rx_tready``
     - 1
     - out
     - high except in core reset
   * - ``eth_link_up``
     - 1
     - in
     - port link status from the MAC
   * - ``tod``
     - 64
     - in
     - time of day, ``{seconds[31:0], nanoseconds[31:0]}``
   * - ``pclk``, ``presetn``, ``psel``, ``penable``, ``pwrite``, ``paddr[17:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``
     - 
     - in
     - APB4 slave
   * - ``pready``, ``prdata[31:0]``, ``pslverr``
     - 
     - out
     - APB4 slave
   * - ``irq``
     - 1
     - out
     - level interrupt, synchronous to ``clk``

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
commit above that is refused. A beat whose sideband is not the expected next
position is counted as a resynchronization, and the tracker waits for a beat
with offset 0 and X 0 before it takes data again. Bytes of a partial basic
frame at that point are dropped.

The tracker labels beats from the sideband and counts BFN. It takes the BFN
from the control bytes mapped as BFN low and high, and the link goes live at
the first hyperframe start after both have been seen. Before that, IQ bytes,
slow C&M, VSD and Ctrl_AxC bytes are not used and no ingress hyperframe start
is signalled, so no packet and no egress start carries a counted BFN. A BFN or
HFN byte that disagrees with the count later is counted and the received
value is taken.

Egress beats are pulled. Once the link's egress timeline has started,
``fo_valid`` stays high and ``fo_data`` with its sideband shows the next
beat. The beat is taken in a cycle with ``fo_ready`` high and the next one is
shown in the following cycle. Lanes above ``B/8`` are zero. If the next beat
is not ready when it is taken, it goes out as zeros with the correct
sideband and counts as an underrun. Before the start, and while egress is
disabled, ``fo_valid`` is low.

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
follows. A failed port sends nothing else until software restores it.

A port fails when ``eth_link_up`` is low, when ``tx_tready`` stays low for
the programmed stall limit inside a frame, or when software disables it.
Every link it served moves to its backup port. Links listed in the failed
port's shed mask are shed instead, and their packets are dropped and counted
at the packetizer.

RX accepts a beat in every cycle outside core reset. A frame is stored whole
before it is looked at. It is dropped and counted when its CRC-32 is wrong,
when ``rx_tuser`` is high on any beat, when it is longer than 1530 bytes or
when it does not fit the 4 KB receive buffer.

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
     - ``S`` (bit 7), ``E`` (bit 6), ``flow_id`` (bits 5:0)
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
   * - 23:16
     - X of the first basic frame
     - segment index in the hyperframe
     - zero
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
and wraps at 2^31. It advances for every packet the flow closes, including
one dropped inside the block, so the far end sees the loss. The timestamp is
the linear position of the packet's first basic frame (AxC) or first
hyperframe (VSD and Ctrl_AxC). T is chosen per flow. Slow C&M always uses
sequence numbers and a commit with T=1 on it is refused.

AxC flows
~~~~~~~~~

A packet holds ``N_bf`` consecutive basic frames of one container
(``N_bf`` per link, 1 to 256), ``N_bf*N_c`` bits in basic-frame order, padded
with zero bits to a byte. Packet boundaries lie on a grid of ``N_bf`` basic
frames counted from X=0 of the hyperframe where the link's configuration
became active, shifted by the container's phase. Basic frames of that
hyperframe before the first boundary are not carried. ``S`` is set when the
packet contains a basic frame with X=0.

Stuffing bits are sent as zero and played back as received:

- Method 1: over a block of ``2^k`` basic frames counted from the same
  origin, the last ``N_st`` bits of the container are stuffing.
- Method 3: a 256-bit mask per container marks the basic frames whose
  container ends with one stuffing sample of the programmed width.

VSD and Ctrl_AxC flows
~~~~~~~~~~~~~~~~~~~~~~

The flow's control-word bytes form V bytes per hyperframe, in ascending
control word number and ascending Y. For Ctrl_AxC this is the order of
column Xs=0, then Xs=1, and so on. A packet holds ``K_hf`` whole hyperframes
and is sent as soon as its last byte is in. When V exceeds 1500 bytes,
``K_hf`` is one and a hyperframe is cut into segments of a programmed size,
the last one shorter. ``S`` is set on a packet that starts a hyperframe.
Software keeps every packet between 64 and 1500 bytes of payload.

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
zeros, and ``n`` goes into the extended header (0 meaning 8). A frame is
split into segments of ``P_cm`` bytes (64 to 1500) and the last segment has
``E`` set. A frame that fails its CRC, is aborted on the line or exceeds the
programmed maximum ends with ``E`` and ``abort`` set if part of it has
already been sent, or is dropped whole otherwise.

A frame whose body and FCS are 16 bits or fewer is counted as a CRC error.
At the far end, segments of one frame carry consecutive sequence numbers and
are placed by number, so a reordered segment finds its place and a repeated
one is counted and ignored. A frame is sent to the framer when it is
complete. A frame still missing a segment when the programmed reorder time
has passed since a later segment arrived is dropped and counted, and so is a
frame whose last segment has ``abort`` set. Reassembly holds the frame in
progress and the frame after it, so a segment of a third frame, or one 32 or
more numbers past the first segment of the frame in progress, drops that
frame at once instead of after the reorder time. The transmitter regenerates
the flags, the stuffing and the FCS.

Fast C&M flow
~~~~~~~~~~~~~

The framer's frame is sent as it is, with the addresses and type copied, zero
padding to 60 bytes and a CRC-32 FCS added, and no RoE header. Toward the
framer the FCS is checked and removed, and the frame is delivered with the
zero padding it had on the wire, because its original length is not carried.
Both directions are policed by a token bucket per link. A received frame goes to a link when its source address
under the link's mask equals the link's fast C&M address, and its EtherType
is not the RoE EtherType of a matching link.

Demapper rules
--------------

Classification. A frame goes to link L when its destination address is the
link's local MAC and its EtherType the link's RoE EtherType, ``ver`` is zero,
``pkt_type`` is 0x00 or the link's AxC type, and its ``flow_id`` is valid in
the link's received flow map and names a local flow of the same kind. Other
RoE frames are counted as bad headers or unknown and dropped. A frame that
is dropped never touches flow state.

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

Playout. The reader takes every basic frame and control word when its egress
label comes up. Data that is missing is played as zeros and counted once as
lost, and a slot is emptied as it is read, so data is never played twice.

Egress timeline
---------------

Each link runs one egress label count. It starts in one of two modes:

- Local: at the first ingress hyperframe start after egress is enabled, with
  label h, the builder waits the programmed number of core cycles and then
  shows label h, X 0, offset 0, as its first beat.
- Timed: the builder shows the programmed label (BFN, HFN, X 0) as its first
  beat at the first pull where ``tod`` is at or after the programmed start
  time.

From then on the label of each beat is the next one in order: X wraps into
HFN, HFN wraps at 150 into BFN and BFN wraps at 4096. An egress beat with
label e carries the source data of label e. The sync word, HFN and BFN bytes
are synthesized from the label and the programmed sync word. VSD and
Ctrl_AxC of hyperframe e are those of source hyperframe ``e - L``, L being
the link's control lag, because their packets fill over whole hyperframes.
Fast C&M and unmapped control bytes are zero. Software restarts the timeline
by disabling and enabling egress.

Scheduler
---------

Each port serves in this order: AxC flows holding tokens from their
guaranteed-rate bucket, control flows holding tokens, AxC without tokens,
control without tokens. Within a group links and then flows take turns. A
non-AxC frame waits while an AxC packet of a link on the same port is due
before it would finish, unless it has waited its flow's maximum wait.

Configuration and commit
------------------------

Per-link configuration and tables have an active and a pending bank.
Software writes the pending bank and commits with an activation label h.
The mapper side switches at its hyperframe start with label h. The parser and
playout writer choose the bank per packet, by whether its position is before
or after h. The builder switches AxC at egress label h and VSD and Ctrl_AxC
at ``h + L``. The commit completes when both sides have switched. The
register chapter gives the commit rules and the reasons a commit is refused.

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
       free
   * - playout writer and reader on one slot
     - the reader takes a slot only when its position is at most f, and the
       writer only writes positions after f, so they never meet on a slot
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

Registers
---------

.. include:: registers.rst
