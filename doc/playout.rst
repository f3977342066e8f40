Playout buffer
==============

Each link has one playout buffer (``cj_pob``). It holds the AxC, VSD and
Ctrl_AxC payload of received packets in per-flow rings indexed by position,
answers the scatter's slot reads and the builder's control byte reads in
order, and counts every packet it drops and every slot it has to zero-fill.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organisation
     - Users
   * - Ring RAM
     - two ``cj_ram_sp`` banks of 4096 x 64 bits, word ``a`` in bank ``a[0]``
     - writer (writes, edge reads), read engine
   * - Validity RAM
     - four ``cj_ram_dp`` banks by slot bits [1:0], together 32 flows x 1024
       slots x {valid, lap[1:0]}
     - reader (read, invalidate), writer (duplicate check, set)
   * - Segment validity RAMs
     - two ``cj_ram_dp`` of 2048 x {valid, lap[1:0]}, even and odd segments,
       entry {flow, segment / 2, hyperframe slot}
     - control reader (read, invalidate), writer (duplicate check, set)
   * - Staging RAM
     - ``cj_ram_dp``, two packet buffers of 256 x 64 bits
     - parser side writes, writer reads
   * - Table copies
     - flops, ``{bank, flow}`` x ring base, N_c, enable, and for flows 32
       and 33 ring base, K_hf, SEG, V, RING_HF, enable (``cj_pob_ctab``)
     - writer and readers look up in the same cycle

The validity RAMs are swept to zero after reset (32768 cycles). All three
input ports hold ready low until the sweep ends.

``cj_pob`` takes three size parameters, at full size by default: FLOW_AW
(AxC flows with validity, 5), SLOT_AW (validity slots per flow, 10) and
RING_AW (ring RAM words, 13). Proofs can run at reduced sizes from the same
RTL. A reduced size keeps the low bits of flow, slot and word address, so
the configuration must stay inside it. The sweep then covers at least the
2048 entries of the control validity RAMs.

Rings and slots
---------------

The ring of container ``c`` starts at byte ``CJ_FL_RING`` of flow table word
4 and holds D slots of N_c bits in stream order, so slot ``s`` starts at bit
``ring*8 + s*N_c``. D comes from the active bank and must be equal in both
banks.

The reader keeps the furthest fetched position ``f``, its slot ``sf`` and its
lap ``lf`` (ring pass count modulo 4). The slot of a position ``p`` is
``sf + (p - f)``, minus D once it reaches D, with the lap incremented. The
difference is taken modulo P and is only used when it lies in (0, D], so no
divide is needed.

The builder's origin pulse opens the window. It sets ``f`` to the position
just before the first egress label, on the last slot and one lap on, so the
first request takes slot 0. A request whose position is neither ``f`` nor
``f + 1`` restarts the ring at slot 0 and moves the lap on by two, so entries
of the two laps still in the RAM cannot match. Until the origin every AxC
packet is dropped and counted early. After it, a packet whose first basic
frame lies before the first egress label is counted late. In timed mode the
origin comes as soon as egress is enabled, not at the start time.

Writer
------

Packets arrive whole in a staging buffer, so the parser is never stalled by
the RAM arbitration in mid-packet. The staging RAM holds two packet buffers,
filled in turn, and the writer handles them in the same order.

The writer is a pipeline of three stages, and each stage holds one packet (or
one run of a packet) at a time:

- Decision. It takes the next complete buffer that has not been decided yet,
  also while the previous packet is still streaming.
- Stream. It reads the edge words, streams the shifted payload from the
  staging RAM into the write queue and releases the staging buffer after its
  last read.
- Close. It sets the slots of a run valid as its words are written.

A run enters the close stage as soon as the close stage is free, which is
usually while it still streams. The stream stage takes the next run (the
second run of the same packet, or the next packet) only after the current
run has pushed its last word and has entered the close stage. So one packet
is decided while the previous one streams, the validity writes of one run
overlap the stream of the next, and every accepted run is always in the
stream stage, the close stage or both.

Decision
~~~~~~~~

1. It snapshots ``f``, ``sf``, ``lf`` and takes ``p - f`` and the packet
   hyperframe against ``reg_cmt_hf`` modulo their ranges.
2. It picks the bank by position and looks up ring base and N_c.
3. It drops the packet as early when the window is not open yet or the
   container is disabled. Otherwise it drops it as late when ``p - f`` is
   zero or negative, and as early when ``p - f + N_bf > D``.
4. It reads the validity of the first slot. Valid with the slot's lap means
   a duplicate, which is dropped. An AxC packet whose first slot is not valid
   is then tested once more against ``f`` as it stands in the cycle of the
   read, and dropped as late when ``p - f`` is now zero or negative. The
   reader may have fetched and cleared the slot since the snapshot, and a
   duplicate at the edge of the window is then counted late.
5. In the same cycle as the validity read it compares the packet with each
   accepted packet in the stream and close stages. The packet is a
   duplicate when the flow and the segment are equal and its first slot
   with its lap is one of the slots, with their laps, that the other packet
   will set valid: ``s0 - t0`` below ``c`` on lap ``l``, or
   ``s0 + (R - t0)`` below ``c`` on lap ``l + 1``, where ``t0``, ``l`` and
   ``c`` are the first slot, lap and valid slot count of the other packet
   and R the ring size in slots.
6. It computes the first run length and the slot offset of the packet. The
   stream stage turns them into bit address, words, shift and edge masks in
   three cycles when it takes the run.

The validity read cannot see slots that an earlier packet has accepted but
not yet set, because slots are set only after their words are written. The
compare covers exactly those packets, so two copies of one packet
back to back are still caught. A packet leaves the compare once the close
stage has set its last slot, from the next cycle on, when the validity RAM
answers for it.

A dropped packet sends its event from the decision stage and then passes
through the stream stage without writing, only to release its staging
buffer in order.

Stream
~~~~~~

A run is the part of a packet before the ring end, or after it, so a
packet that passes the ring end has two runs. A run reads its partial head
and tail words, streams the shifted payload through the write queue and
merges the edge words.

The edge reads of a run are issued after the previous run has pushed its
last word. A previous word can then only be in the write queue or in the
RAM. Each edge read compares its word address with every entry of the
queue. On a match the youngest matching entry is forwarded and the RAM is
not read. Otherwise the RAM is read, and no write to that word can follow,
because the previous run has pushed all of its words. Back-to-back packets
of one flow share the word at their boundary, so the head merge of the
second one usually takes the tail word of the first from the queue. The
forwarding also covers two rings that end and start in one word.

The staging RAM has one read port, so a run streams one word per cycle. The
staging buffer is released after the last staging read of the packet, and
the parser can fill it again while the writer still merges and writes.

Write queue
~~~~~~~~~~~

The write queue holds eight words in push order, each with its address and
bank (address bit 0). Three of them cover the words in flight between the
staging read and the push, and the other five ride out cycles in which the
reader holds a bank. In a cycle the two oldest entries can be written, each
in its own bank:

- the oldest when its bank is granted;
- the second when it lies in the other bank and that bank is granted,
  also when the oldest has to wait.

An entry written ahead of the oldest stays in the queue, marked done, and
leaves with it. Two entries in one bank are always written in queue order,
so two writes of one word (the shared boundary word) keep their order. A
run streams consecutive words, which alternate between the banks, so at
least one of the two oldest entries can be written in every cycle in which
the reader holds one bank.

Close
~~~~~

A slot is set valid with its lap only after every word up to the one holding
its last bit has been written. When the stream stage sets up a run it
records the number of queue pushes so far (all of them belong to earlier
runs). Entries leave the queue in order, so the entries that have left
beyond that number are the written prefix of the run. Entries of the
previous run that are still queued are therefore never counted for the new
run. Slots of an old-bank packet at or after the activation position are
written but left invalid, unless the flow agrees in both banks as the
interface chapter gives (Configuration and commit). For AxC flows the
agreement bit comes from the table copy (``tb_same``), and for VSD and
Ctrl_AxC from the control table copy and L of both banks (``ct_same``).
Both are compared from flops in every cycle. Runs are closed in order, one at a time.

The AxC validity RAM has four banks by slot bits [1:0], so the close stage
sets up to four consecutive slots of a run in one cycle, one per bank. A
bank in which the reader invalidates in that cycle is skipped, and the
cursor stops at the first slot it cannot pass. Control slots are set one
per cycle in the control reader's RAMs.

Arbitration with the reader
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read engine issues at most one RAM read per cycle, so at least one bank
is free for the writer in every cycle. The same holds for the validity
banks. The reader reads and invalidates one slot per cycle, and the
writer's duplicate read and its slot writes wait only on the bank the
reader uses in that cycle. On a bank that both want, the read
engine goes first and the writer wins after losing twice in a row on that
bank. The writer never has two operations on one bank in a cycle, and its
queue writes go ahead of its edge reads.

Budget
~~~~~~

A port delivers a packet of ``n`` payload bytes every ``(n + 48) * 8``
bit times at 25 Gb/s, which is ``(n + 48) * 0.184`` cycles at 575 MHz
(48 bytes of Ethernet and RoE header, FCS, preamble and gap). The writer
needs, per packet:

- stream: ``ceil(n/8) + 1`` ring words and one more staging read when the
  shift needs the previous payload word;
- between two runs: about eight cycles (three to push the last word, three
  to set up the run, the edge reads and their data);
- decision: about ten cycles, hidden behind the previous stream;
- close: ``N_bf / 4`` cycles or more, hidden behind the next stream.

With a backlog the next buffer is filled while the current one streams.
The parser fills a buffer at one word per cycle after its release, and the
decision then needs about ten cycles, so the period is the larger of the
stream with its gap, the refill with its decision and the close:

.. list-table::
   :header-rows: 1

   * - Payload
     - Arrival interval
     - Stream and gap
     - Refill and decision
     - Writer period
   * - 256 bytes
     - 304 x 0.184 = 55.9 cycles
     - 34 + 8 = 42 cycles
     - 32 + 2 + 10 = 44 cycles
     - about 44 cycles
   * - 1500 bytes
     - 1548 x 0.184 = 284.8 cycles
     - 190 + 8 = 198 cycles
     - 188 + 2 + 10 = 200 cycles
     - about 200 cycles

The unit testbench measures the period with a queue of packets present at
once and the reader running (``unit_pob_rate256``, ``unit_pob_rate1500``,
``unit_pob_slots``):

.. list-table::
   :header-rows: 1

   * - Packets
     - Arrival interval
     - Measured period
   * - 256 and 248 bytes, N_bf 8, ten flows
     - 55.9 cycles
     - 40.4 cycles
   * - 1500 bytes, N_bf 8, one flow
     - 284.8 cycles
     - 198.9 cycles
   * - 256 bytes, N_bf 128 (N_c 16), thirty flows
     - 55.9 cycles
     - 49.8 cycles

A writer that took one packet at a time would need about 61 cycles at 256
bytes. After a 40 us hold of a 10 Gb/s link the burst arrives at port rate
(one packet every 55.9 cycles), and the pipelined writer stays ahead of it. In ``unit_pob``
at most two packets (608 bytes) wait at the port during that burst.

The ring RAM has room for this. At 10 Gb/s a link needs at most about 0.68
reader words per cycle (at most 2400 IQ bits per basic frame at T = 160,
plus one word per container and request, 32 containers, one basic frame
every 149.7 cycles, about 101 words). The writer needs one word per cycle
while streaming and two edge reads per run. Together this is below the two
bank accesses per cycle.

The validity write ports are the other limit. The reader invalidates one
slot per container and basic frame (about 0.21 per cycle for 32 containers)
in one bank and goes first there, and the close sets up to four slots per
cycle. A packet therefore needs at least ``N_bf / 3.8`` cycles of close,
overlapped with the next stream, and a 256-byte packet keeps up with the
port for N_bf up to about 200.

Rules kept
~~~~~~~~~~

The window test, the lap-tagged validity, the duplicate test, the event
codes, the bank choice per packet and the invalidation on read are the same
as before the pipeline, except that an AxC packet whose first slot reads
empty is tested against ``f`` once more at the validity read. The writer still finishes a packet within 2D basic
frames of its snapshot. From its decision to its last validity write a
packet waits for at most the previous run with its close and then its own
run and close, about ``2 * (ceil(n/8) + 10 + N_bf/3.8)`` cycles. The window
is at least ``N_bf + 2`` basic frames, so 2D is at least 6 basic frames
(898 cycles) and grows with N_bf. The largest case is a 1500-byte packet
with N_bf 255 (N_c 47): ``2 * (188 + 10 + 67) = 530`` cycles against 2D of
at least 257 x 2 x 149.7 cycles. With N_bf 3 (the smallest for 1500 bytes,
N_c being at most 4095) it is about 400 cycles against 2D of at least 10
basic frames (1497 cycles).

We pipelined the writer because a writer that takes one packet at a time
cannot keep up with one port's line rate, and the requirements ask for no
drop at 10 Gb/s per link with payloads of 256 bytes or more.

Control flows
-------------

VSD (flow 32) and Ctrl_AxC (flow 33) use the same staging buffer, writer
and read engine as the AxC flows. The ring of a control flow holds RING_HF
hyperframe slots of V bytes from its ring base, so hyperframe slot ``s``
starts at byte ``ring + s*V``. A flow is segmented when V is above 1500
bytes. Its packets then hold segment ``seg`` of one hyperframe, bytes
``seg*SEG`` up to ``min(V, (seg+1)*SEG)``, and otherwise K_hf whole
hyperframes. Validity is kept per hyperframe slot and segment (segment 0 for
unsegmented flows), tagged with the lap. V must not exceed 8·SEG.

The control reader (``cj_pob_crd``) keeps per flow its furthest fetched
hyperframe ``fc``, its slot and its lap, and moves them like the AxC reader:
the same hyperframe keeps the slot, the next one takes the next slot, and any
other jump restarts the ring at slot 0 two laps on. We keep this state per
flow and not per link because the two rings have their own RING_HF. The
builder's origin pulse at egress hyperframe ``o`` sets ``fc = o - L - 1``
(modulo 614400) on the last slot, one lap on, with L taken from the active
bank. Until the first origin every control packet is dropped as early.

Writer. ``cj_pob_cwin`` makes the decision for a control packet in the same
four cycles that the decision stage spends on an AxC decision, from a
snapshot of the flow's window taken when the decision stage takes the packet. With ``d = hf - fc``
modulo 614400 the packet is:

- late when ``d`` is zero or at least 307200;
- early when the window is not open or ``d + K > RING_HF`` (K is 1 for a
  segment), and when the flow is disabled or RING_HF is zero (the parser has
  already dropped packets of a flow whose V or K_hf is zero, or whose segment
  lies past V);
- a duplicate when its first hyperframe slot (segment) is valid for its lap.

The bank follows the packet's first hyperframe against ``reg_cmt_hf``. The
writer then runs its usual one or two runs with a slot pitch of V bytes, and
a segment starts ``seg*SEG`` bytes into its slot. The length written comes
from the configuration (K_hf·V bytes, or the segment length). The parser has
already dropped a packet of any other length as a bad header. A slot becomes valid after the word holding its last byte has been
written. An old-bank packet leaves the slots at or after the activation
hyperframe invalid, unless the flow agrees in both banks (Close, above).

Reader. A ``bld_cr`` request passes five stages: position update, segment
bounds and slot offset (``s*V`` is an 8 x 13 multiply), segment indices by
comparing the first and last byte with ``k*SEG`` for k = 1 to 7, validity
read, then hit test with invalidate and LOST. Because a request of up to 20
bytes can cross one segment boundary and even and odd segments sit in
separate RAMs, both segments are read in one cycle. The request hits when
every segment it touches is valid for the lap. A segment is invalidated
when its last byte is read, hit or miss. LOST is counted once per flow and
hyperframe, at its first missing request. A request that is out of range
(flow disabled, V zero, or bytes past V) is answered with zeros, hit low and
no event.

The job (byte address times eight, ``8*nbytes`` bits, hit) goes through a
four-entry queue to the read engine, which returns 1 to 3 words with the
bytes packed from lane 0. As on the AxC side, a request for a new
hyperframe waits in stage 0 until every earlier control request has issued
its RAM reads.

Reader and read engine
----------------------

A request passes four stages: position update, validity read, hit test with
invalidate and LOST event, and bit address. The job (bit address, N_c, hit)
goes to a four-entry queue. The read engine serves AxC and control jobs in
request order per port and alternates between ports. A hit reads
``ceil(N_c/64) + 1`` words and returns ``ceil(N_c/64)`` shifted words with the
bits past N_c cleared. A miss returns the same number of zero words without a
RAM access.

A request for a new position waits in stage 0 until every earlier request has
issued its RAM reads. Without this hold the writer, seeing the advanced ``f``,
could accept a packet for ``f - 1 + D`` and overwrite the slot of ``f - 1``
while its reads still sat in the queue.

Arbitration
-----------

.. list-table::
   :header-rows: 1

   * - Resource
     - Order
   * - Ring bank (each)
     - read engine first; the writer wins after losing twice in a row on
       that bank; writer queue writes ahead of writer edge reads
   * - Validity write port (each bank)
     - reset sweep, reader invalidate, writer
   * - Validity read port (each bank)
     - reader, writer
   * - Segment validity write ports
     - reset sweep, control reader invalidate, writer
   * - Segment validity read ports
     - control reader, writer
   * - Flow event output
     - merged LOST counts and the writer queue of DUP, LATE or EARLY (8
       entries) take turns when both wait

Reader and writer never use one bank in the same cycle, so the ring RAM needs
no bypass. A validity read in the cycle the writer sets the same entry
returns the old entry, and the reader's invalidate one cycle later clears
the new one. The position is then counted lost and the packet's late write
stays invalid for every later lap, because the next read of that slot carries
the next lap and clears it again. This only holds while the writer finishes a
packet within 2D basic frames of its snapshot (see the rules kept by the
writer pipeline).

Flow events
-----------

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
   * - ``CJ_FEV_DUP``
     - first slot already valid for its lap
   * - ``CJ_FEV_LATE``
     - first basic frame at or before ``f``
   * - ``CJ_FEV_EARLY``
     - last basic frame at or after ``f + D``, container disabled, or window not yet open
   * - ``CJ_FEV_LOST``
     - slot read while not valid for its lap, once per flow and basic frame
       (AxC) or hyperframe (VSD, Ctrl_AxC)

The readers are never held by the event path. Each of the 34 flows (32 AxC,
VSD and Ctrl_AxC) has its own 10-bit count of LOST events not yet handed to
the counter unit, and a miss only adds one to it. A sweep visits the flows
in turn and hands a nonzero count over as one event that carries the count
(``pob_fev_amount``), or 255 of it when it is larger. The sweep stays on a
flow until its count is empty, so a count above 255 leaves in several
events in a row. The writer's events still queue one by one, and the writer
waits when its queue of 8 is full. When both wait, a count and a queued
event take turns.

We size the count from the worst case, with these bounds:

- each reader reports at most one miss per cycle, so a flow misses at most
  once per cycle and the buffer at most twice;
- the counter unit serves its nine sources in turn, one per cycle, and an
  APB counter read takes the slot at most once in 8 cycles (the access
  engine needs that long per read), so this buffer gets an event through at
  least once in 11 cycles;
- a count waits for at most one writer event, so a handover takes at most
  22 cycles, and an empty flow is passed in one cycle.

In a round of W cycles the sweep makes at most 34 + 2W/255 handovers, and
up to three events (the output register and the counter unit's two-entry
queue) can already wait ahead of the first. So
W ≤ 34 + 3 x 11 + 22 (34 + 2W/255), which gives W ≤ 985. A count therefore
stays at 986 or below and never reaches the 1023 a 10-bit count holds, and
every LOST is counted. A miss reaches the counter RAM at most about 1,000 cycles
after it occurs, and a flow's LOST counter can rise by up to 255 at a time.
The checker asserts that no miss finds its count full
(``a_lost_count_room``) and that the readers are held only while the
validity RAMs are swept (``a_readers_not_held_by_events``).

``unit_pob_lost_worst`` (``make test``) asks for flow 0 41 times and for
every other AxC flow once in each basic frame of 80 cycles, all missing, keeps the writer queue full with late packets, and
lets the counter unit take one event in 11 cycles. In that run the largest
count waiting was 324, and every one of the 14,400 misses was counted. The
bench does not drive the control reader or counter reads.

Protocol models
---------------

Two Murphi models sit in ``model/``, and ``make model`` runs them with a
limit of five minutes each. The times below are of one run with two
verifier threads (``RUMUR="rumur --threads 2"``).

``pob_msgs.m`` covers the messages of one flow with positions modulo 16, a
window of 3, packets of 2 basic frames (and 1 in a second run), two packets in
flight with loss, duplication and reordering, the reader advancing, lap tags,
invalidation on read, slot reuse and a commit whose activation position is off
the packet grid. Every accepted position is tracked, so the model checks that
only data written for exactly that position is played, that an accepted
position is never zero-filled, and that a duplicate is only counted when its
position is really held.

``pob_pipe.m`` is the writer and reader pipeline of one flow, cycle by cycle,
with the writer pipelined as above: the decision of the next packet during
the stream of the current one, the snapshot, the validity read and write
ports with reader priority, the slot and lap compare against the packets in
the stream and close stages, the edge reads with forwarding from the write
queue, the write queue that writes its two oldest entries in separate
banks, validity after commit, the two banks with another flow's reads taking
the issue slot at random, the writer's two-refusal priority per bank, and
the hold on a new position. Slots are half a word and the ring ends
mid-word, so every packet merges edges and wrapping packets write the same
word twice. It checks the played data, that no write changes a slot the
reader still owes, that the half word past the ring end is kept, that no
packet is accepted whose first slot is already held by an accepted packet
(a ghost map of held slots), and that the writer and the reader always
finish (liveness). Packets are offered at the first grid position at or
after ``f - 1`` and the next one.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time
   * - ``pob_msgs`` (N_bf 2)
     - 5,358
     - under 1 s
   * - ``pob_msgs`` (N_bf 1)
     - 45,594
     - under 1 s
   * - ``pob_pipe`` (P 12, two threads)
     - 672,694
     - 48 s

Left out: several flows, the control flows, the validity banks and the
old-bank cut in the pipeline model, restarts of the window in both models,
and positions wrapping at P (the environment keeps every difference inside
half of the modulus). The pipeline model was cut to positions modulo 12 and
two offered packets per cycle, because with 16 positions and three
candidates it ran past five minutes (over 6.5 million states). Its write
queue holds two entries, and its queue writes go ahead of the edge read on
a bank, so an edge read there never passes a queued write to its word. A
copy of the model without forwarding also passes, so there the forwarding
only saves cycles. In the RTL queue of eight entries a queued write to the
edge word can sit behind the two oldest, and forwarding is what keeps the
merge right. That case is covered by simulation only. VSD and
Ctrl_AxC are not modelled in either model. Their window, lap and
invalidation rules are those of the AxC flows per hyperframe, but the
segment validity and the invalidation on the last byte are checked only by
simulation.

Findings and decisions
----------------------

- A packet of the old bank whose basic frames reach the activation position
  made the reader play slots of the new ring that were never written. The
  writer now leaves those slots invalid, so they are counted lost.
- A late validity write (from a stale snapshot) with a 2-bit lap aliases after
  four laps. The model found it with an unboundedly slow writer. We keep the
  2-bit tag and rely on the writer finishing within 2D basic frames.
- Setting validity before the data is written lets the reader play the old
  slot. The validity of a slot follows the commit of its last word.
- Accepting ``p = f`` writes a position the reader has already taken.
  Dropping the invalidate or skipping the last-frame test plays a stale or
  misplaced slot. With invalidation and a strict window the lap tag is not
  needed in the message model. It is needed for the late writes above and for
  window restarts.
- The smoke bench found the tail merge of a second run using the head's old
  word. The model merges by edge and did not share the fault.
- The hold on a new position is not needed at the model's queue depth of
  two or three, because the writer's decision takes longer than the queue
  drains. The RTL queue holds up to 156 RAM reads, so we keep it.
- With the writer pipelined, a copy of a packet decided while the first
  copy streams reads its first slot as invalid. The pipeline model without
  the slot compare accepts it at once (715 states), and the compare
  against the stream and close stages closes it. The unit testbench sends
  such copies back to back on one port and on both ports.

Known limits
------------

- A control hyperframe slot whose last byte is never requested (a map with
  fewer bytes than V) stays valid for its lap. The 2-bit lap tag hides it for
  the next three laps, and it can be played four laps later if no packet for
  the slot arrives in between.
- The control window does not follow a change of RING_HF between banks.
- A packet with more than about 200 slots (N_c below about 10 bits at
  256-byte payloads) cannot keep up with a port, because the writer sets at
  most four slots per cycle.
- The window does not follow a change of D between banks.
