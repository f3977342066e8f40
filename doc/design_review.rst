Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later by reading the plan
against the requirements. Each finding below came with a failing case, and
the Fix column says how the plan was changed, or that it was not. The last
column names the test or run that covers it. The results of the named tests are those of ``make test``, and the
known-issues list names every one that fails.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - With N_bf below 32 equal packet phases make AxC packets close
       together, and a 1500-byte control frame in flight blocks the next AxC
       frame for about 285 cycles.
     - high
     - Programmed phase per container, class order with tokens, guard band
       for non-AxC frames up to their maximum wait.
     - Latency test at four links of 10 Gb/s (not written yet)
   * - 2
     - 32 AxC at 10 Gb/s with 1500-byte payloads need 314 basic frames of
       ring, about 200 fit in 64 KB.
     - high
     - The limit ``D - N_bf - margin`` is stated and validation refuses an
       N_bf that does not fit D. Listed as a known limit.
     - Playout delay test at 256-byte payloads and beyond the limit (not
       written yet)
   * - 3
     - With N_bf=1 at 10 Gb/s, 40 us of reordering spans 154 sequence
       numbers, beyond a sequence window, and playable packets were dropped.
     - high
     - Acceptance by position and lap-tagged validity; sequence numbers only
       count.
     - ``reorder_nbf1``, ``reorder_nbf2``
   * - 4
     - A port failing mid-frame freed pages that its requeued packet still
       used, and the free list held a page twice.
     - high
     - Held beat, closing beat from registers, the requeued descriptor owns
       the pages.
     - ``port_fail_link``, ``port_fail_stall``, ``port_fail_load_first``,
       ``port_fail_load_mid``, ``port_fail_load_fcm``, free-list assertion
       in ``cj_pkt_sva``
   * - 5
     - Four links on one port after a failover starved control flows and
       exhausted the TX buffer.
     - high
     - Class order with tokens, per-flow page caps, programmed shedding.
     - ``port_fail_load_mid``, ``port_fail_load_bp``,
       ``port_fail_load_shed``
   * - 6
     - At the BFN wrap a packet at BFN 0 was judged late or early, and a T=0
       anchor produced BFN 4096.
     - high
     - All position arithmetic modulo P, BFN candidates modulo 4096.
     - ``bfn_wrap``
   * - 7
     - A late packet at the window edge set validity of slots already played
       as zeros, and one lap later stale samples were played uncounted.
     - high
     - Accept only after the furthest fetched position, lap-tagged validity,
       the reader empties what it reads.
     - Murphi models (``make model``), ``window_late``, ``window_early``,
       ``window_dup``
   * - 8
     - After a table change new-format packets were written into the old
       ring, and VSD of the lag hyperframes was packed under the old map.
     - high
     - Bank per packet by position, reader switches at h and h + L, changed
       rings do not overlap draining ones.
     - ``cfg_change_axc``, ``cfg_change_stuff``, ``cfg_change_map``
   * - 9
     - Slow C&M with T=1 let a duplicated or lost segment through with a
       fresh FCS.
     - high
     - T=1 refused on slow C&M; reassembly by sequence number.
     - ``scm_split3``, ``scm_split3_dup``, ``scm_split3_loss``,
       ``scm_split3_reorder``
   * - 10
     - T a multiple of B rules out 10 Gb/s at B=64 and widths of 24, 48 and
       56 bits.
     - high
     - Beats are slices of the basic-frame byte stream with a byte offset.
     - ``wide``, ``wide_sweep1``, ``wide_sweep2``
   * - 11
     - A 75-bit container with N_bf=27 gives 2025-bit packets, and the word
       holding the boundary mixed two packets.
     - high
     - The gather pads to a byte, flushes and restarts at bit 0 at each
       boundary.
     - ``unit_axg``
   * - 12
     - The plan checked a CRC-32 on framer fast C&M frames, which carry none,
       and appended one toward the framer.
     - high
     - Append toward Ethernet, check and strip toward the framer.
     - ``fcm_roundtrip`` and the pcap check against zlib
   * - 13
     - One piece per cycle per beat fails at T=128, B=16 with 32 AxC.
     - medium
     - The gather packs IQ bytes into 64-bit groups first.
     - ``unit_axg``
   * - 14
     - After a table change T=0 AxC packets were placed by an anchor from
       before the change, eight packets of IQ were misplaced and played.
     - high
     - Every AxC packet carries the HFN and X of its first basic frame, so
       its position needs no anchor.
     - Header fields of every packet in the reference model,
       ``cfg_change_axc``
   * - 15
     - A port stalled on the last beat of a frame, was failed, and later
       completed that frame, so its pages were freed twice.
     - high
     - A held beat with ``tlast`` counts as sent: no requeue, no closing
       beat, pages freed once when the failure is declared.
     - ``port_fail_last``, ``port_fail_load_last``
   * - 16
     - A burst released after 40 us of delay needs 63 playout RAM accesses
       in 57 cycles on one port, and the RX buffer overflows.
     - high
     - The playout SRAM is two one-port banks interleaved by word address.
     - Burst after 40 us of delay at 10 Gb/s (not written yet)
   * - 17
     - A duplicated or reordered slow C&M segment aborted a frame whose
       segments all arrived.
     - high
     - Repeats are counted and ignored, early segments are held, a gap is
       declared after the reorder time, frames go out when complete.
     - ``scm_split3_dup``, ``scm_split3_reorder``
   * - 18
     - More than 1500 bytes of VSD per hyperframe made the map refusable.
     - medium
     - A hyperframe may span segments, with the segment index in the
       extended header and validity per segment.
     - ``vsd_ctrl``, and ``vsd_big`` at 1520 bytes per hyperframe
   * - 19
     - With two 10 Gb/s links per port every long control frame is forced
       out by its maximum wait and delays several AxC packets past 200
       cycles.
     - high
     - Not fixed yet. The guard band holds long frames; placing phases so
       that links sharing a port leave a common gap is open.
     - Latency test with live control flows (not written yet)
