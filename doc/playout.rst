Playout buffer
==============

Each link has one playout buffer (``cj_pob``). It holds the AxC payload of
received packets in per-flow rings indexed by position, answers the scatter's
slot reads in order, and counts every packet it drops and every basic frame it
has to zero-fill.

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
     - ``cj_ram_dp``, 32 flows x 1024 slots x {valid, lap[1:0]}
     - reader (read, invalidate), writer (duplicate check, set)
   * - Staging RAM
     - ``cj_ram_dp``, two packet buffers of 256 x 64 bits
     - parser side writes, writer reads
   * - Table copies
     - flops, ``{bank, flow}`` x ring base, N_c, enable
     - writer and reader look up in the same cycle

The validity RAM is swept to zero after reset (32768 cycles). All three input
ports hold ready low until the sweep ends.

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

The reader's first request opens the window at its position. Any later
request whose position is neither ``f`` nor ``f + 1`` restarts the ring at
slot 0 and moves the lap on by two, so entries of the two laps still in the
RAM cannot match. Until the first request every AxC packet is dropped and
counted early.

Writer
------

Packets arrive whole in a staging buffer, so the parser is never stalled by
the RAM arbitration in mid-packet. The writer takes one packet at a time:

1. It snapshots ``f``, ``sf``, ``lf`` and takes ``p - f`` and the packet
   hyperframe against ``reg_cmt_hf`` modulo their ranges.
2. It picks the bank by position and looks up ring base and N_c.
3. It drops the packet as late when ``p - f`` is zero or negative, and as
   early when ``p - f + N_bf > D``, when the container is disabled or when the
   window is not open yet.
4. It reads the validity of the first slot. Valid with the slot's lap means
   a duplicate, which is dropped.
5. It writes the ring in one or two runs (two when the packet passes the ring
   end). A run reads its partial head and tail words, streams the shifted
   payload through a four-entry write FIFO and merges the edge words.
6. A slot is set valid with its lap only after the word holding its last bit
   has been written. Slots of an old-bank packet at or after the activation
   position are written but left invalid.

The writer never overlaps two packets. The next packet reads the RAM only
after the previous one's writes and validity updates have all landed, which is
what makes the edge read-merge-write safe between adjacent packets.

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
   * - Ring bank
     - read engine first; the writer wins after losing twice in a row
   * - Validity write port
     - reset sweep, reader invalidate, writer
   * - Validity read port
     - reader, writer
   * - Flow event FIFO (8)
     - reader LOST, writer DUP, LATE or EARLY

Reader and writer never use one bank in the same cycle, so the ring RAM needs
no bypass. A validity read in the cycle the writer sets the same entry
returns the old entry, and the reader's invalidate one cycle later clears
the new one. The position is then counted lost and the packet's late write
stays invalid for every later lap, because the next read of that slot carries
the next lap and clears it again. This only holds while the writer finishes a
packet within 2D basic frames of its snapshot. A 1500-byte packet takes
about 260 cycles, well inside the 600 cycles of the smallest useful window
(D = 2).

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

Protocol models
---------------

Two Murphi models sit in ``model/``, and ``make model`` runs them with a
limit of five minutes each.

``pob_msgs.m`` covers the messages of one flow with positions modulo 16, a
window of 3, packets of 2 basic frames (and 1 in a second run), two packets in
flight with loss, duplication and reordering, the reader advancing, lap tags,
invalidation on read, slot reuse and a commit whose activation position is off
the packet grid. Every accepted position is tracked, so the model checks that
only data written for exactly that position is played, that an accepted
position is never zero-filled, and that a duplicate is only counted when its
position is really held.

``pob_pipe.m`` is the writer and reader pipeline of one flow, cycle by cycle:
the snapshot, the validity read and write ports with reader priority, the edge
reads, the write FIFO, validity after commit, the two banks with another
flow's reads taking the issue slot at random, the writer's two-refusal
priority, and the hold on a new position. Slots are half a word and the ring
ends mid-word, so every packet merges edges and wrapping packets write the
same word twice. It checks the played data, that no write changes a slot the
reader still owes, that the half word past the ring end is kept, and that the
writer and the reader always finish (liveness).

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
   * - ``pob_pipe``
     - 4,295,584
     - 140 s

Left out: banks, several flows and the control flows in the pipeline model,
restarts of the window in both models, and positions wrapping at P (the
environment keeps every difference inside half of the modulus).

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

Known limits
------------

- VSD and Ctrl_AxC are not stored yet. Control packets are dropped without an
  event and every ``bld_cr`` request is answered with zero words and hit low.
- The payload length is not checked against N_bf x N_c.
- A packet takes about 29 cycles beyond one cycle per word (decision, edge
  reads, drain), so a 311-byte packet needs about 68 cycles.
- The window does not follow a change of D between banks.
