Formal proofs
=============

``make formal`` runs SymbiYosys on small wrappers under ``formal/``. Each
wrapper instantiates one unit unchanged, drives its inputs freely under
``assume`` rules that stand for the neighbouring units, keeps a shadow model
of what the unit holds and checks it with immediate assertions. Run
directories go to ``build/formal``. The proofs run side by side, each under
the time limit in its ``.sby`` file, and the target fails when any proof
fails, errors or runs out of time.

The page allocator has no size parameters, so its proofs run at full size
(256 pages, 36 flows). ``cj_sch_queue`` takes its flow count and page width
as parameters, and its proof runs at 6 flows and 16 pages. Tracked items (one page, or two descriptors and their
flow) are registers without reset or initial value, which the solver
treats as arbitrary constants, so a property shown for them holds for
every page or descriptor.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Properties
     - Engine
     - Depth
     - Result
     - Runtime
   * - ``pkt_page_count``
     - ``cj_pkt_page``
     - free count equals fresh pages plus free list plus prefetch, free
       count plus allocated pages is 256, pointer and prefetch bounds,
       ``pg_none`` exact, a free page is offered within 2 cycles
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 4)
     - time-out
     - 243 s
   * - ``pkt_page_own``
     - ``cj_pkt_page``
     - a page is never handed out while allocated, a free page sits in
       exactly one place (fresh, one free list slot, read in flight,
       prefetch head), never twice in the free list
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 2)
     - time-out
     - 242 s
   * - ``sch_queue``
     - ``cj_sch_queue``
     - descriptors of a flow leave in FIFO order, a requeued descriptor
       leaves first, a dequeued descriptor was queued in that flow with its
       length and FCS flag, a flow with queued descriptors is never empty,
       nothing leaves an empty flow
     - smtbmc bitwuzla, BMC
     - 20 cycles
     - pass
     - 85 s

Environment rules
-----------------

- ``cj_pkt_page``: allocation only while ``pg_avail``, flows and owners
  below 36, and the release walk frees only allocated pages. The walk
  follows chains written by the packetizer, whose own assertions keep every
  chain on pages it holds, so the allocator is judged alone here.
- ``cj_pkt_page``: the two tasks lean on each other. The count task assumes
  that an allocation takes a free page and the ownership task assumes the
  counts. Each uses the other only through registered state, so the pair is
  sound once both close.
- ``cj_sch_queue``: a page is enqueued only while neither the unit nor the
  engine holds it, dequeue only from a non-empty flow when ``dq_ready`` is
  high, and a requeue hands back the last dequeued descriptor. Token
  buckets are tied off. The bucket clear after reset takes the first 7
  cycles, so the bound leaves 13 cycles of queue traffic.

Not covered
-----------

- The page allocator proofs do not close within their limits yet, so
  ``make formal`` fails. The runtimes above are those of the last
  ``make formal`` for the allocator and of a single run of ``sch_queue``. A bounded run from reset does not help, because
  the free list is used only after all 256 fresh pages are handed out.
- The release walk of ``cj_pkt_page`` (chain following, round-robin grant
  of the three release requests) and its bound on free request latency
  have no proof yet.
- ``cj_prs_rxq`` (pointer order, dropped frames, exactly-once reads) and
  the playout window rules of ``cj_pob_wr`` and ``cj_pob_rd`` have no proof
  yet and are checked in simulation only.
