Formal proofs
=============

``make formal`` runs SymbiYosys on small wrappers under ``formal/``. Each
wrapper instantiates one unit unchanged at a reduced size, drives its inputs
freely under ``assume`` rules that stand for the neighbouring units, keeps a
shadow model of what the unit holds and checks it with immediate
assertions. At most two proofs run at once (``JOBS``, default 2), each under
the time limit in its ``.sby`` file, and the target fails when any proof
fails, errors or runs out of time. Run directories go to ``build/formal``.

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
     - 32 s
   * - ``pkt_page_own``
     - ``cj_pkt_page``
     - 16 pages, 3 flows
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 2)
     - 240 s
     - pass
     - 19 s
   * - ``pkt_page_walk``
     - ``cj_pkt_page``
     - 16 pages, 3 flows
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 4)
     - 240 s
     - pass
     - 12 s
   * - ``prs_rxq``
     - ``cj_prs_rxq``
     - 16 words, 2 descriptors
     - smtbmc bitwuzla, BMC
     - 32 cycles
     - 900 s
     - pass
     - 449 s
   * - ``sch_queue``
     - ``cj_sch_queue``
     - 6 flows, 16 pages
     - smtbmc bitwuzla, BMC
     - 20 cycles
     - 600 s
     - pass
     - 309 s

The figures are those of one ``make formal`` on commit ``cc306c7`` with two
proofs at once, while other jobs kept the load average near 20 on the 8
cores. The whole target took 449 s, set by ``prs_rxq``. It has not been
timed on a quiet machine.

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
     - none yet

The receive FIFO twin keeps a scoreboard of every frame, because the
simulation carries real data. The formal wrapper tracks one frame instead.
The twins of ``cj_pkt_page`` check every page each cycle, where the proof
tracks one.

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
  7 cycles, so the bound leaves 13 cycles of queue traffic.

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
- The playout window rules of ``cj_pob_wr`` and ``cj_pob_rd`` have no proof
  yet and are checked in simulation only.
