Formal proofs
=============

``make formal`` runs SymbiYosys on small wrappers under ``formal/``. Each
wrapper instantiates one unit (or two) unchanged at a reduced size, drives
its inputs freely under ``assume`` rules that stand for the neighbouring
units, keeps a shadow model of what the unit holds and checks it with
immediate assertions. At most two proofs run at once (``JOBS``, default
2), each under the time limit in its ``.sby`` file, and the target fails
when any proof fails, errors or runs out of time. Run directories go to ``build/formal``.

The units take their sizes as parameters with the full size as default, so
the wrappers only pass smaller values. Tracked items (one page, two
descriptors and their flow) are registers without reset or initial value,
which the solver treats as arbitrary constants. A property shown for them
therefore holds for every page or descriptor.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Size
     - Engine
     - Depth
     - Time limit
     - Result
     - Runtime
   * - ``pkt_page_count``
     - ``cj_pkt_page``
     - 16 pages, 3 flows
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 4)
     - 240 s
     - pass
     - 4 s
   * - ``pkt_page_own``
     - ``cj_pkt_page``
     - 16 pages, 3 flows
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 2)
     - 240 s
     - pass
     - 3 s
   * - ``pkt_page_walk``
     - ``cj_pkt_page``
     - 16 pages, 3 flows
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 4)
     - 240 s
     - pass
     - 2 s
   * - ``prs_rxq``
     - ``cj_prs_rxq``
     - 16 words, 2 descriptors
     - smtbmc bitwuzla, BMC
     - 32 cycles
     - 900 s
     - pass
     - 36 s
   * - ``sch_queue``
     - ``cj_sch_queue``
     - 6 flows, 16 pages
     - smtbmc bitwuzla, BMC
     - 20 cycles
     - 600 s
     - pass
     - 23 s
   * - ``pob_window_set``
     - ``cj_pob_wr``
     - 2 flows, D 3 or 4
     - abc bmc3
     - 26 cycles
     - 900 s
     - pass
     - 22 s
   * - ``pob_window_once``
     - ``cj_pob_wr``, ``cj_pob_rd``
     - 2 flows, D 3 or 4
     - abc pdr
     - unbounded
     - 900 s
     - pass
     - 22 s

The runtimes are those of one ``make formal FORMAL_JOBS=2`` on commit
``4f89591``, which took 59 s in all.

Properties
----------

Every property has a concurrent twin that runs in Verilator in the bound
checker of its unit, except where the table says otherwise.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assertion
     - Property
     - Concurrent twin
   * - ``pkt_page_count``
     - ``a_count``
     - the free count equals the pages not yet handed out fresh plus the free
       list plus the prefetch, and the free count plus the allocated pages
       is the page count
     - ``a_free_sum``, ``a_pages_map`` (``cj_pkt_sva``)
   * - ``pkt_page_count``
     - ``a_bounds``
     - fresh counter and free list count stay within the page count, the
       list pointers differ by the list count, at most two prefetched heads
     - ``a_fl_ptr``, ``a_fl_bound``, ``a_pf_bound``
   * - ``pkt_page_count``
     - ``a_none``
     - ``pg_none`` is asserted exactly when no page is free
     - ``a_none_exact``
   * - ``pkt_page_count``
     - ``a_prefetch``
     - while a page is free, ``pg_avail`` is low for at most 2 cycles in a
       row
     - ``a_prefetch``
   * - ``pkt_page_own``
     - ``a_alloc_free``
     - a page is never handed out while it is allocated
     - ``a_alloc_free``
   * - ``pkt_page_own``
     - ``a_one_place``
     - an allocated page is nowhere in the allocator, and a free page sits
       in exactly one place (fresh range, one live free list slot, list
       read in flight, a prefetch head)
     - ``a_one_place``
   * - ``pkt_page_own``
     - ``a_no_copy``
     - a page is never in two live free list slots
     - ``a_no_copy``
   * - ``pkt_page_walk``
     - ``a_walk_first``, ``a_walk_next``, ``a_walk_stop``, ``a_walk_idle``
     - the walk frees the granted page, then the next page of each link
       that is not a chain end, and frees nothing else
     - same names
   * - ``pkt_page_walk``
     - ``a_fair``, ``a_rr_range``
     - a waiting release request (either free queue or the drop request)
       sees at most two grants to the others before its own
     - same names
   * - ``pkt_page_walk``
     - ``a_held_flow``
     - the page count of every flow equals its allocations less the freed
       pages whose link names it as owner
     - ``a_held_flow``
   * - ``pkt_page_walk``
     - ``a_link_copy``, ``a_walk_read``
     - the walk reads the link word last written for the page
     - ``a_walk_read``
   * - ``prs_rxq``
     - ``a_verdict``, ``a_verdict_one``
     - every frame gets exactly one verdict event (kept, CRC, MAC error or
       overflow), 3 cycles after its last beat
     - ``a_rxq_verdict``, ``a_rxq_verdict_one`` (``cj_prs_rxq_sva``)
   * - ``prs_rxq``
     - ``a_started``, ``a_mark_kept``
     - only kept frames leave, a dropped frame is never read, and a kept
       frame is read at most once
     - ``a_rxq_kept``, ``a_rxq_order``
   * - ``prs_rxq``
     - ``a_whole``, ``a_order``
     - a frame leaves whole with no word of another frame inside it, and
       frames leave in the order they were kept
     - ``a_rxq_order``
   * - ``prs_rxq``
     - ``a_length``, ``a_bytes``
     - the frame leaves with its own word count, ``rxq_wq_last`` on its last
       word and the byte count of its last beat
     - ``a_rxq_length``, ``a_rxq_bytes``
   * - ``sch_queue``
     - ``a_no_gain``
     - nothing leaves an empty flow
     - ``a_dequeue_nonempty`` (``cj_sch_queue_sva``)
   * - ``sch_queue``
     - ``a_first_real``, ``a_first_data``, ``a_order``, ``a_second_flow``,
       ``a_no_loss``
     - descriptors of a flow leave in FIFO order, a requeued descriptor
       leaves first, a dequeued descriptor was queued in that flow with its
       length and FCS flag, a flow with queued descriptors is never empty
     - ``a_dequeue_order``, ``a_queue_no_loss`` (``cj_sch_queue_sva``)
   * - ``pob_window_set``
     - ``a_set_window``
     - a slot is set valid only for a position of its packet that lay
       strictly after ``f`` and before ``f + D`` at the packet's snapshot
     - ``a_set_window`` (``cj_pob_sva``)
   * - ``pob_window_once``
     - ``a_play_once``
     - a set is played (a job pushed with its hit bit) at most once
     - ``a_play_once``
   * - ``fresh`` task, not closed
     - ``a_play_fresh``
     - a play finds a valid entry that was set for exactly the position
       requested, never one left from an earlier lap or position
     - ``a_play_fresh``

The receive FIFO twin keeps a scoreboard of every frame, because the
simulation carries real data. The formal wrapper tracks one frame instead.
The twins of ``cj_pkt_page`` check every page each cycle, where the proof
tracks one.

The scheduler queue twins keep a model queue of every flow and compare
each dequeue with its front, where the proof tracks two pages of one flow.
The playout twins keep the position of the last set of every AxC validity
entry, where the proof keeps one entry.

Environment rules
-----------------

The ``assume`` rules stand for the neighbouring units.

- The page allocator count and ownership tasks allocate only while
  ``pg_avail`` is high, keep flows and owners below the flow count, and
  let the release walk free only allocated pages. The walk follows chains
  written by the packetizer, whose own assertions keep every chain on
  pages it holds (``a_free_taken`` checks the rule in simulation), so the
  allocator is judged alone here.
- These two tasks lean on each other. The count task assumes that an
  allocation takes a free page and the ownership task assumes the counts.
  Each uses the other only through registered state, so the pair is sound
  once both close.
- The walk task sends the walk only to pages whose link was written since
  reset, and a drop request holds its page until it is taken. It does not
  assume that freed pages are allocated. In simulation ``a_walk_written``
  and ``a_dr_hold`` check both rules.
- In the receive FIFO proof the script cuts the CRC compare
  (``wr_crc_ok``) to a free input, so any frame can pass or fail the FCS
  check. The unit looks at payload only through the CRC, so two data values
  are enough. Every word of the tracked frame carries 1 and every other
  word carries 0. The tracked frame is picked freely at its first beat,
  words are popped only while ``rxq_wq_valid`` is high, and ``dsp_credit``
  is free.
- Memories and registers without reset start at zero in the receive FIFO
  proof, which keeps the solver fast at this depth. A read of a word that
  was never written therefore looks like a word of an untracked frame.
- The scheduler queue proof enqueues a page only while neither the unit
  nor the engine holds it, dequeues only from a non-empty flow while
  ``dq_ready`` is high, and requeues only the last dequeued descriptor.
  Token buckets are tied off. The bucket clear after reset takes the first
  5 cycles, so the bound leaves 15 cycles of queue traffic.
- The playout window proof runs ``cj_pob_wr`` (with its stream and close
  stages) and ``cj_pob_rd`` without the rest of ``cj_pob``. The wrapper
  carries the port rules of the validity banks as ``cj_pob`` has them (the
  reader reads and invalidates first, the writer reads and sets on the
  other banks) and stores only the tracked entry, so every other entry
  reads as a free value. Staging data, ring words, bank grants (never
  without a request), the event queue and the read engine's pops and done
  pulses are free. At most two staging buffers are out at once.
- The close stage's readiness (every word up to a slot's last bit written)
  is cut to a free input, so a slot can be set in any cycle of its run.
  The properties do not depend on when a set happens, only on which slot,
  lap and position it names.
- Only AxC flows 0 and 1 are used, the window D is 3 or 4 slots, N_bf is 1
  to D - 2, N_c is 16 and ring bases are 0. There is no commit in
  progress. The origin pulse comes once, and after it the scatter asks
  only for ``f`` or ``f + 1``. The sweep of the validity RAMs is taken as
  done, so every entry starts invalid.
- In ``pob_window_set`` the reader's published ``f``, slot, lap and run
  flag are cut to free values (slot below D), so the writer is judged
  against any snapshot the reader could hand it.
- A packet finishes within two reader laps of its snapshot. This is the
  writer's rule from the playout chapter (2D basic frames), and without it
  a late set could alias the 2-bit lap four laps on.

Scheduler queue twins
---------------------

The checker bound to ``cj_sch_queue`` keeps, for each of the 36 flows of a
link, a model ring of {page, length, FCS flag} that follows the unit's own
enqueue, requeue and dequeue strobes. A requeue goes in ahead of the
front and an enqueue behind the back. ``a_dequeue_order`` checks that every
dequeue takes the model's front with its length and flag, which covers the
FIFO order, the requeue at the head and the data of ``a_first_data``.
``a_queue_no_loss`` checks that a flow's ``nonempty`` flag equals the model
holding a descriptor, so no descriptor is lost and no flow shows one it
does not hold. The descriptor in the input register is not yet queued in
either. Both are bound in ``tb_top`` on every link, so every top-level
test runs them, and in ``tb_sch_order``.

Playout window
--------------

The wrapper tracks one AxC validity entry (a flow and a slot, both picked
freely in the reset cycle) and keeps beside it the position its last set
was made for. Each packet carries its position, its basic frame count and
the reader's ``f`` at its snapshot from the decision through the stream
stage to the close stage, so a set of slot ``s`` on lap ``l`` stands for
position ``p + k``, with ``k = s - s0`` on the packet's first lap and
``s + D - s0`` on the next. The reader carries the requested position
through its stages, and a play is a job pushed with its hit bit.

- ``a_set_window`` checks that a set stands for a position strictly after
  the snapshot's ``f`` and before ``f + D``, inside the packet's own basic
  frames and valid count.
- ``a_play_once`` checks that a play finds an entry not played since its
  set.
- ``a_play_fresh`` checks that a play finds a valid entry set for exactly
  the requested position.

Each property is its own task of ``pob_window.sby``, because abc pdr
closes one output much faster than three at once. The results differ:

- ``a_play_once`` is proved unbounded by abc pdr (``pob_window_once``).
- ``a_play_fresh`` did not close. The ``fresh`` task ran out of its 900 s
  under abc pdr, and so did a copy that kept every position below 32. A
  run at the smallest size the wrapper allows (one flow, D = 3, so N_bf is
  1) reached its 170 s limit with pdr at frame 11 and nothing proved. It is
  not in ``make formal``, and only its twin checks it.
- ``a_set_window`` did not close under abc pdr in 900 s either, with the
  full reader or with the reader's published position cut to free values
  (the ``set`` task keeps the cut). ``make formal`` runs it as a bounded
  check with abc bmc3 at 26 cycles. In a trial run bmc3 reached 26 cycles
  in about two minutes and spent over three more on the 27th.

A bounded run of ``a_play_fresh`` does not fit either. The first play of
the tracked entry comes at cycle 27 at the earliest, and a stale play needs
a lap on top. A bmc3 run of the ``fresh`` property to 32 cycles passed the
first 26 cycles in 2 s of solver time and was still on cycle 27 when it
reached its 420 s limit. An unbounded proof needs invariants that tie the
entry's lap and position to the reader's ``f``, slot and lap, and every
packet in the writer to its snapshot. Those rest on the window rule, which
is proved only to 26 cycles, and they are not written. The property
therefore stays out of ``make formal`` until they are.

The bound of ``pob_window_set`` does not cover a lap. The ``reach`` task
(not in ``make formal``, expected to fail) finds the first set of the
tracked entry at cycle 24, because the origin, the writer's decision, the
stream set-up and the close take that long. A play comes at least three
cycles after the set it reads, so no play falls inside 26 cycles. The
bounded task therefore checks the sets of the first packet that reaches
the tracked entry and nothing later. A lap of the reduced window would
take about 20 more cycles, because each new position waits until the reads
of the previous one are issued.

We planted faults in a copy of the RTL (not committed) to see both sides
catch them:

.. list-table::
   :header-rows: 1

   * - Fault
     - Proof
     - Twin in ``tb_pob``
   * - window test lets ``p - f + N_bf`` reach ``D + 1`` (``cj_pob_wr``)
     - ``pob_window_set`` fails at cycle 23
     - ``a_window`` fires first in ``unit_pob`` and stops the run
   * - second run of a packet keeps the first run's lap (``cj_pob_wr_run``)
     - not found within 26 cycles, the second run of a packet starts later
     - ``a_set_window`` fires in ``unit_pob_slots``, the other three tests pass
   * - first slot one past its position (``cj_pob_wr``)
     - not run against ``fresh``, and a 26-cycle bmc3 run of all three
       properties does not find it because no play is inside the bound
     - ``a_play_fresh`` fires in all four tests, after the bench's own data errors
   * - reader never invalidates (``cj_pob_rd``)
     - abc pdr on ``once`` undecided after 900 s, at frame 8, where a
       second play of one set needs about 29 cycles
     - not caught, all four tests pass
   * - hit test ignores the lap (``cj_pob_rd``)
     - not run
     - not caught, all four tests pass

Limits
------

- The receive FIFO proof is bounded at 32 cycles from reset. Two cover
  points in the wrapper show what the bound reaches, and a cover run to
  34 cycles found the tracked frame leaving after a dropped frame at cycle
  23 and after one kept frame at cycle 30. The tracked frame leaving behind
  two or more kept frames is therefore beyond the bound. An
  unbounded proof needs invariants that tie the shadow frame to the RAM,
  descriptor and word queue contents, and they are not written.
- The receive FIFO proof shows that a kept frame is read at most once. That
  it is read at all is not proved, because that depends on the reader
  getting credit.
- The walk proof bounds the wait of a release request in grants, not in
  cycles, because a walk lasts as long as its chain.
- The playout window proof leaves out window restarts (a request that is
  neither ``f`` nor ``f + 1``, or a second origin), commits with the
  old-bank cut, the control flows, the LOST counts and the data path. A
  restart moves the lap on by two, so two restarts before the reader
  passes a slot bring back its old lap, which is the known aliasing of the
  2-bit tag. The window rule after a restart is checked in simulation
  only.
- Neither the twins nor the unit testbench's own checks caught the two
  planted faults that need a repeated request or an entry left unread for
  a lap (a lost invalidate, a hit test without the lap), so
  ``unit_pob``, ``unit_pob_rate256``, ``unit_pob_slots`` and
  ``unit_pob_reset`` do not reach those cases.
