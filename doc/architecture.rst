Architecture
============

Cheongju-RoE maps four CPRI links onto two Ethernet ports and back. In the
mapper direction a link's basic-frame words are split into flows, each flow is
packed into RoE packets, and the packets leave on a port. In the demapper
direction packets from either port are sorted by flow, held in a playout
buffer and woven back into a CPRI word stream with a fixed delay. One instance
does both directions for all four links.

Everything runs on the core clock ``clk`` (575 MHz target) except the APB
slave, which runs on ``pclk`` and reaches the core through a request and
acknowledge bridge. All registers, tables and counters live in the core
domain.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Per
     - Job
   * - Ingress position tracker
     - ``cj_trk``
     - link
     - follows the position sideband, recovers HFN and BFN, splits beats into
       control-word and IQ bytes, flags hyperframe starts, captures ``tod``
   * - Control-word demultiplexer
     - ``cj_cwd``
     - link
     - subchannel map lookup, steers bytes to HDLC receive, VSD and Ctrl_AxC
   * - HDLC engine
     - ``cj_hdlc_ing``, ``cj_hdlc_egr``
     - link
     - destuffing, CRC-16 check and segmentation toward Ethernet; reassembly,
       FCS, stuffing and flags toward the framer
   * - Fast C&M bridge
     - ``cj_fcm_ing``, ``cj_fcm_egr``
     - link
     - CRC-32 append and check, token-bucket policing both ways, egress FIFO
   * - AxC container mapper
     - ``cj_axc_gather``, ``cj_axc_scatter``
     - link
     - container geometry and stuffing, gather IQ into payloads, scatter back
   * - RoE packetizer
     - ``cj_pkt``
     - link
     - TX packet buffer and pages, Ethernet and RoE headers, sequence numbers
       and timestamps
   * - Egress scheduler
     - ``cj_sch``
     - block
     - 144 flow queues, AxC in close order, control with tokens, guard
       band, port engines, failover
   * - Ingress parser and classifier
     - ``cj_prs``
     - block
     - RX FIFOs, CRC-32, header parse, flow lookup, sequence accounting,
       position recovery, dispatch to links
   * - Playout buffer
     - ``cj_pob``
     - link
     - 64 KB of per-flow rings indexed by position, window, lap-tagged
       validity, zero fill
   * - Egress frame builder
     - ``cj_bld``
     - link
     - egress timeline and delay, sync, HFN and BFN synthesis, control word
       insertion, framer handshake
   * - Registers, statistics, interrupts
     - ``cj_reg``
     - block
     - APB bridge, register file, banks and commit, counters, interrupts

``cj_link`` holds one link's units, and ``cj_roe_top`` holds four links, the
parser, the scheduler and the register unit. Shared leaf modules are
``cj_ram_sp`` and ``cj_ram_dp`` (RAM wrappers with simulation models),
``cj_sync`` and ``cj_rst_sync`` (synchronizers), ``cj_crc32_d64`` and
``cj_crc16_d8``.

Conventions
-----------

Signals between units carry the prefix of the unit that drives them
(``trk_``, ``cwd_``, ``hdi_``, ``hdo_``, ``fci_``, ``fco_``, ``axg_``,
``axs_``, ``pkt_``, ``sch_``, ``prs_``, ``pob_``, ``bld_``, ``reg_``). A
ready is named after the unit that drives it and the stream it accepts
(``pkt_axg_ready``). Pipeline registers inside a unit carry a stage suffix
(``_s1``, ``_s2``).

A data word is 64 bits holding up to eight bytes. Byte ``j`` sits at
``data[8j+7:8j]`` and a count gives the number of valid bytes, always from
lane 0 up, unless a per-lane mask is given. A bit sequence is laid out in
stream order: sequence bit ``i`` is bit ``7 - i%8`` of byte ``i/8``. The IQ
area of a basic frame, container bits, AxC payloads and playout rings all use
stream order, so a byte-aligned container maps to payload bytes one to one.

Streams use valid and ready. A stream without a ready never stalls, and its
receiver is sized for the worst case, with an assertion on its FIFO.

Configuration banks
-------------------

Each link has two banks of configuration. The scalar words live in
``cj_reg`` and reach the units as two 1024-bit vectors,
``reg_lcfg_b0`` and ``reg_lcfg_b1``; word ``i`` of the link window is bits
``[32i+31:32i]`` and ``cj_regmap.vh`` names every field. Tables live in the
units that use them, one copy per user, and are written through the table
bus.

``reg_act_bank`` is the active bank. Software writes the other bank
(``reg_tbl_bank`` always names it) and commits with an activation hyperframe
``h`` (``reg_cmt_hf``, the linear hyperframe BFN*150 + HFN). While
``reg_cmt_busy`` is high a user at or after ``h`` uses the pending bank and a
user before ``h`` the active one. The comparison is modular: ``(x - h) mod
614400`` below 307200 means at or after. ``cj_reg`` flips ``reg_act_bank``
and drops ``reg_cmt_busy`` in the same cycle, once the ingress tracker has
passed ``h`` and the builder has passed ``h + L``, so no user sees a change.
Users compare ``h`` in pipelines up to three cycles deep and qualify the
result with the current ``reg_cmt_busy``, so ``reg_cmt_hf`` is settled while
the commit is checked, hundreds of cycles before ``reg_cmt_busy`` rises.

The bank travels with the data. The tracker chooses the ingress bank at the
hyperframe start with label ``h``, or at the hyperframe where it takes data
again when ``h`` passed while it waited after a resynchronization, and tags
every output with it; the demultiplexer, gather, HDLC receiver and packetizer
use the tag. The parser and the playout writer choose the bank per packet by
its position. The builder chooses its bank at egress label ``h`` for AxC and
``h + L`` for VSD and Ctrl_AxC, and tags its requests.

Table bus. ``reg_tbl_we`` writes ``reg_tbl_wdata`` to word ``reg_tbl_addr``
(byte offset in the link window divided by four) of link ``reg_tbl_link``, in
bank ``reg_tbl_bank``. ``reg_tbl_re`` reads the same word of the pending
bank. ``cj_reg`` drives the bus from flops, and strobes are at least four
cycles apart. Every unit that decodes the bus registers it at its input and
decodes the address in the next cycle. ``cj_cwd``, ``cj_axg_cfg``,
``cj_axc_scatter``, ``cj_pkt_ftab``, ``cj_bld_pf``, ``cj_prs_cls``,
``cj_prs_len``, ``cj_pob`` and ``cj_prs`` use the shared input stage
``cj_tbl_in``, and ``cj_sch`` has its own.

The owner of a word drives its ``*_tbl_rdata`` in exactly the third cycle
after the strobe and zero in every other cycle, so the read data of all owners
can be ORed. An owner that registers the bus has one cycle for the decode and
the table or RAM read, and one for the output register. Owners are ``cj_cwd``
(subchannel map), ``cj_axc_gather`` (containers and masks), ``cj_pkt`` (flow
table) and ``cj_prs`` (received flow map). ``cj_bld``, ``cj_axc_scatter``,
``cj_pob`` and ``cj_sch`` keep copies of what they need and never drive read
data. A table write never collides with a lookup, because lookups read the
active bank and writes go to the other.

Every table copy holds zero after a core reset, in both banks, so a word that
software never writes acts as a word written with zero. Copies in flops take
the asynchronous reset. A RAM copy is swept with zeros through its write port
right after reset, in 256 or 512 cycles, and the commit checks of ``cj_reg``
write zeros into theirs for the whole counter clear of ``cj_reg`` (interface
chapter, Clocks and resets), in which no APB access reaches the core. No
sweep outlasts that clear, so no table write arrives during one. The parser
and scheduler checkers assert this (``a_tbl_clear``), and so do the gather
and builder checkers (``a_mask_clr_write``, ``a_map_clr_write``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Copy
     - Storage
     - After a core reset
   * - ``cj_cwd``
     - subchannel map, lookup and readback copies
     - RAM
     - swept in 512 cycles, an entry looked up meanwhile reads as class none
   * - ``cj_bld_pf``
     - subchannel map, one RAM per bank
     - RAM
     - both swept in 256 cycles, no lookup is issued until the sweep ends
   * - ``cj_axg_cfg``
     - container table and its derived fields
     - flops
     - reset
   * - ``cj_axg_cfg``
     - stuffing masks
     - RAM
     - swept in 512 cycles, the cutter reads no mask until the sweep ends
   * - ``cj_axc_scatter``
     - container enable, first bit and N_c
     - flops
     - reset
   * - ``cj_pkt_ftab``
     - flow fields of the writer
     - flops
     - reset
   * - ``cj_pkt_ftab``
     - flow table for readback
     - RAM
     - not cleared, a flag per word set by its first write makes a word never
       written read as zero
   * - ``cj_pob``, ``cj_pob_ctab``
     - ring base, N_c and enable of each flow, control flow fields
     - flops
     - reset
   * - ``cj_prs_cls``, ``cj_prs``
     - received flow map of each parser, and its readback copy
     - RAM
     - one sweep of 512 cycles in ``cj_prs`` serves these three RAMs and the
       two below, and a map entry looked up meanwhile reads as not valid
   * - ``cj_prs_len``
     - N_c of each container, one RAM per length check
     - RAM
     - the ``cj_prs`` sweep, and a check meanwhile takes N_bf as zero
   * - ``cj_prs_len``
     - K_hf, SEG and V of the VSD and Ctrl_AxC flows
     - flops
     - reset, and a write during the sweep is dropped
   * - ``cj_sch``
     - FLOW word 2 (rate and burst)
     - RAM
     - swept in 512 cycles, a refill whose word was read meanwhile is dropped
   * - ``cj_sch``
     - maximum waits and the fields of the port gap check
     - flops
     - reset
   * - ``cj_reg_cmt_map``, ``cj_reg_cmt_scan``
     - slow C&M map and table snoop of the commit checks
     - RAM
     - written with zeros through the counter clear (``init_cnt``)

Unit interfaces
---------------

Tracker to demultiplexer (``trk_cw_*``). One output per beat that holds
control-word bytes. The lanes are those of the beat and ``trk_cw_mask``
marks the control-word lanes; a beat holds bytes of at most one control word.
``trk_cw_x`` is the control word number (the X of its basic frame),
``trk_cw_y`` the Y of the lowest marked lane, and higher marked lanes follow
in Y order. ``trk_cw_hf`` is the linear hyperframe.

Demultiplexer to tracker (``cwd_sw_*``). For control words of class sync,
HFN, BFN low and BFN high, the byte at the entry's first Y, with its class
and hyperframe. The tracker checks every HFN byte against the sideband and
counts a mismatch. It takes BFN from these bytes at the first lock, then
compares the received BFN with its count once per hyperframe, counts a
mismatch and continues from the received value.

Tracker to gather (``trk_iq_*``). One output per beat that holds IQ bytes,
in beat lanes with ``trk_iq_mask``. When the first IQ byte of a basic frame
is in the beat, ``trk_iq_sof`` is set and ``trk_iq_sof_lane`` is its lane;
lower marked lanes end the previous basic frame. ``trk_iq_pos`` is the
position of the basic frame that owns the highest marked lane.
``trk_resync`` tells every user to drop partial state; the next output
starts at a basic frame. ``trk_hf_start`` pulses with ``trk_hf_label`` when
a hyperframe starts at the framer.

Demultiplexer to HDLC receive (``cwd_cm_*``). The slow C&M bytes of one
control word, packed from lane 0 in Y order, with their count and bank. No
ready; at most one output per beat.

Demultiplexer to packetizer (``cwd_cb_*``). VSD (``cwd_cb_ctrl`` low) or
Ctrl_AxC bytes of one control word, packed, with count, hyperframe and bank.
``cwd_cb_hfs`` marks the first output of a hyperframe for that flow. Valid
and ready.

HDLC receive to packetizer (``hdi_*``). One slow C&M segment as words of
eight bytes, the count on the last word, ``hdi_last`` on the last word. On
the last word ``hdi_drop`` discards the whole segment, and otherwise
``hdi_end`` (E), ``hdi_abort`` and ``hdi_last_bits`` go into its header.
``hdi_fseg`` (F) is valid on every word of the segment.

Fast C&M ingress to packetizer (``fci_pk_*``). One complete Ethernet frame
with its FCS, padded to 60 bytes before the FCS, as words with count and
last; ``fci_pk_drop`` on the last word discards it.

Gather to packetizer (``axg_*``). Payload words of AxC flow ``axg_flow``
with count and last. Words of different flows interleave; words of one flow
come in order. ``axg_pos`` is the position of the packet's first basic frame
and ``axg_bank`` its bank, both valid on every word. ``axg_drop`` on the
last word discards a packet that a resynchronization or a bank change cut
short.
``axg_next_close`` is
the number of basic frames until the next AxC packet of the link closes.

The gather restarts its packet grid at the first basic frame after a
resynchronization, at a bank change and at the first start after ingress is
enabled. Restarts fall on X 0, so they are at least a hyperframe apart. The
restart holds the cut while the grid keeper works out the resume distance
and writes the changed containers (at most 36 cycles), and while the open
packets it discards leave as drop words, beside the keeper. The packetizer
takes a drop word every three cycles, and every other one while a fast C&M
frame is taken, so the hold reaches about 71 cycles. The framer may send
every beat of a basic frame on consecutive cycles, and the beats of the
basic frame after the restart may follow at once, so the groups of two
basic frames (38 each at T = 160) can arrive while the cut is held or busy.
The group queue holds 128 groups and has no room check, because the framer
cannot be held. The gather bench measures a peak of 75 groups with a fast
C&M frame at the restart and 46 when all 32 packets of a link close in one
basic frame (``unit_axg_bunch_pkt``, ``unit_axg_close_all``).

Packetizer to scheduler (``pkt_desc_*``). A descriptor names the flow, the
first page and the frame length in bytes. ``pkt_desc_fcs`` asks the port
engine to append the CRC-32 (RoE frames); fast C&M frames carry theirs and
their length includes it. Frame byte ``k`` is at byte ``k%256`` of the
``k/256``-th page of the chain, and byte ``b`` of a page is lane ``b%16`` of
128-bit word ``b/16``.

TX buffer read (``sch_rd_*``, ``pkt_rd_*``). Engine ``e`` raises
``sch_rd_req[e]`` with ``{page, word}`` and holds it until a cycle in which
``pkt_rd_gnt[e]`` is also high. That cycle takes the read. The grant comes
from a flop and may be high without a request, so the engine must qualify it
with its own request. The buffer grants an engine in the cycle after it sees
its request, and at most one engine per cycle, so a request issued right
after a taken read is taken in the next cycle and an engine alone can read
every cycle. Grants are withheld while four or more buffer writes wait. Data
returns with ``pkt_rd_valid[e]`` exactly two cycles after the read is taken,
together with ``pkt_rd_next``, the page that follows the read page in its
chain. ``sch_free_valid[e]`` with the first page of a frame
frees the whole chain once ``pkt_free_ready[e]`` is high.

Parser to playout buffer (``prs_pb_*``). The payload of one AxC, VSD or
Ctrl_AxC packet without pad, with first and last. ``prs_pb_flow`` is
the local flow, ``prs_pb_pos`` the position of its first basic frame (AxC)
or first hyperframe (control flows, X = 0) and ``prs_pb_seg`` the segment
index inside the hyperframe. ``pob_rd_pos`` is the reader's furthest fetched
position. The playout buffer takes the packets of its link
in the order the parser delivers them. Its writer is pipelined and decides
the next packet while the current one is written, so it keeps up with one
port's line rate for one link.

Parser to HDLC transmit (``prs_cm_*``). The payload of one slow C&M packet
with its sequence number, F (``prs_cm_fseg``), E, abort and last_bits on
every word. Each port's parser writes the segments into an input queue per
link and port, which never stalls it. ``cj_prs_cmq`` holds the two queues
of a link and reads them a segment at a time, in turn, into a four-word
output FIFO that drives ``prs_cm_*``. ``prs_cm_cut`` marks a segment that
found no room and arrives as one word with its payload length in bits 10:0
of the data. ``prs_cm_lost`` has one pulse per port for a segment that
found every entry taken, and ``prs_cm_idle`` is high while both queues of
the link are empty. The HDLC transmit side takes the first word within 256
cycles and the rest at one word per cycle, whatever its line does.

Parser to fast C&M egress (``prs_fc_*``). One fast C&M frame with its FCS.

Scatter and builder to playout buffer. ``axs_rd_*`` asks for the slot of AxC
flow ``axs_rd_flow`` at position ``axs_rd_pos``. The answer is
``ceil(N_c/64)`` words in stream order with ``pob_ax_last`` on the final
word and ``pob_ax_hit`` low when the slot was not valid for this lap, in
which case the words are zero. ``bld_cr_*`` asks for ``bld_cr_nbytes`` bytes
from byte ``bld_cr_boff`` of the VSD or Ctrl_AxC hyperframe slot at
``bld_cr_pos``; the answer is packed bytes with last and hit. Answers come in
request order. A read invalidates what it reads.

Builder to scatter (``bld_sc_*``, ``axs_iq_*``). The builder names a basic
frame; the scatter answers with its IQ area, ``ceil(15T/64)`` words in stream
order, zero outside enabled containers, last on the final word.

HDLC transmit to builder. ``hdo_byte`` is always the next slow C&M byte for
the line, with the bit order applied; ``bld_cm_take`` consumes it.

Scheduler to register unit (``sch_gap_bad``). One level per link, high when
committing the link's pending bank would leave its port a gap shorter than
the guard band needs. The commit logic refuses a commit of link L with
PORT_GAP while bit L is high.

Events. ``*_ev`` outputs are one-cycle pulses, each counted once by
``cj_reg``. Flow events (``*_fev_*``) carry a flow and a counter code with
valid and ready; the source buffers them. The playout buffer merges its
LOST events per flow and adds a count (``pob_fev_amount``), so one of its
events can stand for several misses.

Scheduler
---------

Each link has one descriptor queue per flow (``cj_sch_queue``), kept as
linked lists through the link's 256 pages, and one order queue of its AxC
packets (``cj_sch_order``). The order queue holds the flow number and the
close stamp of every queued AxC descriptor, oldest first. It follows the
flow queues operation by operation, because it is driven by the same
enqueue, dequeue and requeue strobes that update them:

- an AxC descriptor that enters its flow queue is pushed at the tail with
  the stamp taken when the packetizer handed it over;
- a take or a shed drop of an AxC descriptor pops the head;
- a requeue of an AxC descriptor by a failed port is written in front of
  the head with the stamp it left with.

The flow queues of a link do at most one enqueue, dequeue or requeue per
cycle, and a waiting descriptor stays in their input register until none of
the others is under way. The order queue therefore sees at most one push,
pop or requeue per cycle, and a push never meets a pop of the same link.

The port engines carry the stamp of each AxC frame they hold so that a
requeue can restore it. The engine hands back its back frame before its
front frame, so two requeued packets of one link come back in their old
order.

The stamp is the low 16 bits of a free-running cycle count. The queue is a
circular buffer of 256 entries in a ``cj_ram_dp``, with a count of 9 bits
and a copy of the head entry in flops. The RAM always holds every entry
from the head pointer to the tail:

- a push writes the tail, and also loads the head register when the queue
  was empty;
- a requeue writes the word in front of the head pointer, moves the pointer
  onto it and loads the head register;
- a pop moves the pointer and reads the next word, which reaches the head
  register two cycles later. The head is marked as reloading meanwhile.

The queue cannot overflow because every entry belongs to a queued
descriptor, and every queued descriptor holds at least one page of its
link, which has 256. Descriptors in the port engines hold their pages as
well, so a requeue cannot raise the count past 256 either.

Each head register keeps an age next to its stamp. The age is loaded with
the cycle count less the stamp when the head changes, counts up every cycle
and stops at 65,535. Ages are compared unsigned against each other, so the
comparison is a total order and some link is always the oldest. A stamp
compared with a stamp modulo 65,536 would not be, and three heads spread
around the circle could stop a port for good.

The pick runs in three registered stages:

- for each link, the head flow, its port and three state bits (the head is
  valid, the link can be taken because it is not shed, blocked or in
  blackout, and the link must be waited for because its head is reloading
  or the other engine holds its frames), the control bitmaps, and one age bit for each of the
  six pairs of links from a 16-bit compare of their head ages;
- for each port, the link whose head is older than the heads of all other
  links on the port, and the round-robin flow picks of the three control
  classes;
- for each port, the class order of the interface chapter: released control
  frames with tokens, then that AxC head if it can be taken, then the other
  control classes.

A port waits rather than take a younger AxC packet while the link with the
oldest head is in its blackout, or while any link of the port is reloading
its head or still has frames in the other engine. Those frames come back by
requeue and can be older than every head. The age bits and state bits come
from the same cycle. A head changes only at a take, a drop, a requeue or a
push into an empty queue. The first three put the link into its blackout
for longer than the pipeline, so a candidate is always the head of its link
at the take.

A push into an empty queue loads the head and its age at the clock edge at
which the flow queue raised its nonempty bit before this change, and both
feed the same three stages. A lone AxC packet therefore reaches the take in
as many cycles as before, and the close-to-port depth D of the guard band
is unchanged. ``unit_sch_order_lone`` (``make test``) measures 17 cycles from
the handover of a lone packet to its first beat at ``tx_tvalid``. The same
bench, built by hand on the scheduler before this change, gives 17 cycles
as well.

The scheduler checker keeps its own copy of every order queue, built from
the flow-queue strobes alone. It asserts that the order queue holds exactly
one entry for every queued AxC descriptor, that its head equals the oldest
entry of the copy, that every AxC take and drop is of the head flow, that a
requeue returns the newest taken entry with its stamp, and that a port never
takes an AxC packet while another link it carries has held an older head
since the pick.

Only the four control flows of a link have token buckets, because AxC
packets leave in close order. Shed drains take the AxC head of the link when it is
valid and otherwise the lowest control flow with a queued frame. A core
reset clears the pointers with the flow queues. No other reset reaches the
scheduler.

Guard band
----------

The guard band keeps long non-AxC frames out of the way of AxC packets. An
AxC packet may wait up to S cycles behind a non-AxC frame, so the frame may
start up to S cycles before the next close. Waiting for a stretch as long as
the whole frame does not work: with two 10 Gb/s links on a 25 Gb/s port at
256-byte payloads the AxC packets take 131 of the 149.7 cycles of a basic
frame, so a 283-cycle stretch for a 1518-byte frame never opens, and every
long frame would leave at its maximum wait.

Software places the packets so that each port keeps gaps of at least the
longest frame less S, and the commit check refuses placements that may not.
The check assumes the worst relative position of the runs of different
links, because their packet grids follow their own origins and framers.

The check charges each enabled flow with the longest frame that its own
fields allow. VSD and Ctrl_AxC frames follow from K_hf, V and the segment
size, and fast C&M frames from the ingress policer burst, because a frame
longer than the burst never gets the tokens it needs. A packet above 280
bits is charged 7 beats of overhead and a padded one 11. Charging every
VSD and Ctrl_AxC flow at 1529 bytes and every fast C&M flow at 1518 would
refuse two 10 Gb/s links of 32
containers on a port at N_bf 28 even with short control frames, because they
leave about 63 cycles of free time per packet period against the 267 that
two gaps for a 1529-byte frame need at GUARD 200. The maximum wait of the
control flows grows with the number of flows whose frames do not fit the
slack.

What the scheduler keeps for this:

.. list-table::
   :header-rows: 1

   * - Item
     - Source
     - Use
   * - basic frames to the next AxC close, per link
     - ``axg_next_close``
     - close estimate
   * - cycles since that count changed, and a 64-cycle hold after a close
     - own counters
     - close estimate
   * - AxC flows with queued descriptors, per link
     - own queues
     - guard
   * - head frame length and FCS flag of each non-AxC flow
     - own queues
     - port time of the held frame
   * - maximum wait of flows 32 to 35, both banks
     - FLOW word 3
     - forced release, port gap check
   * - BF_CYCLES, PORT_RATE, GUARD
     - global configuration
     - estimate, port time, slack
   * - container enable, N_c and phase, both banks
     - AXC words 0 and 1
     - port gap check
   * - enables of flows 32 to 35, both banks
     - FLOW word 0
     - port gap check, longest frame
   * - K_hf, segment bytes and V of flows 32 and 33, both banks
     - FLOW words 5 and 6
     - port gap check, longest frame
   * - N_bf, P_cm, FCM_POL_ING burst, ingress enable and primary port, both
       banks
     - scalar words
     - port gap check

The check runs per link on the bank that ``reg_tbl_bank`` names and on the
active bank, one container per cycle, and restarts its pass on the pending
bank after a table write or a bank flip, so its result is at most 64 cycles
old. ``cj_sch`` registers ``trk_bank``, PORT_RATE and BF_CYCLES at its input,
and the check copies its scalar fields into flops, so a bank flip reaches the
check one cycle after the tracker makes it and a scalar change one cycle
after it is written. The run length needs, for every container, the sum over the containers
of the link with a later or equal phase, so the container copies sit in
flops and are compared all at once.

