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
     - ``port_fail_link``, ``port_fail_stall``, free-list assertion in
       ``cj_pkt_sva``
   * - 5
     - Four links on one port after a failover starved control flows and
       exhausted the TX buffer.
     - high
     - Class order with tokens, per-flow page caps, programmed shedding.
     - Failover under full load (not written yet)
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
     - Murphi models (``make model``); directed edge test not written yet
   * - 8
     - After a table change new-format packets were written into the old
       ring, and VSD of the lag hyperframes was packed under the old map.
     - high
     - Bank per packet by position, reader switches at h and h + L, changed
       rings do not overlap draining ones.
     - Container table change on one link under full load (not written
       yet)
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
     - Header fields of every packet in the reference model; the table
       change test is not written yet
   * - 15
     - A port stalled on the last beat of a frame, was failed, and later
       completed that frame, so its pages were freed twice.
     - high
     - A held beat with ``tlast`` counts as sent: no requeue, no closing
       beat, pages freed once when the failure is declared.
     - ``port_fail_last``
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
     - ``vsd_ctrl`` covers VSD and Ctrl_AxC; 1520 bytes per hyperframe is
       not tested yet
   * - 19
     - With two 10 Gb/s links per port every long control frame is forced
       out by its maximum wait and delays several AxC packets past 200
       cycles.
     - high
     - The guard band now works on AxC slack: a non-AxC frame may start up
       to S cycles before the next close, and the port gap check refuses
       placements that leave no gap for it. Reviewed again, see below.
     - Guard assertions in ``cj_sch_sva``, ``unit_sch_gap``; latency test
       with live control flows not written yet

Changed architecture
--------------------

The guard band on AxC slack (finding 19) was reviewed from the requirements
and the specification alone. The specification was changed as the Fix column
says before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 19.1
     - The check compared phases of different links as if their grids
       coincided. A table change of one link at the next hyperframe (N_bf =
       10, 256 mod 10 = 6), or framers 599 cycles apart, made two 1528-byte
       packets fall due together and one waited 285 cycles.
     - high
     - The check no longer compares phases across links. It assumes the worst
       placement of the runs and needs room for one gap per run. The
       specification says that the latency budget between links needs
       aligned framers or an allowance in A.
     - ``unit_sch_gap`` (a third link on the port leaves no room for three
       gaps)
   * - 19.2
     - Two commits in flight on one port were each checked against the
       other's old bank, and the port ended with six 1528-byte packets in a
       1497-cycle period.
     - high
     - Not fixed in hardware, because the scheduler does not see the commit
       state of other links. The specification requires software to commit
       links that share a port one at a time.
     - None
   * - 19.3
     - With short non-AxC frames G went negative, and a single link with
       N_bf = 1 and twelve 200-bit containers passed while it needed 185.5
       of 149.7 cycles.
     - medium
     - Every run must fit in its period, and the free time must reach k
       times ``max(G, 0)``.
     - ``unit_sch_gap`` (twelve and six 200-bit containers at N_bf 1)
   * - 19.4
     - Ports with links of different N_bf were refused, though they were
       lightly loaded (one 240-bit AxC at N_bf 8 and one at N_bf 16).
     - medium
     - Different N_bf are allowed. The free time is taken over the shortest
       period and must hold twice the number of runs plus one gaps.
     - ``unit_sch_gap`` (N_bf 8 and 16 on one port)
   * - 19.5
     - A maximum wait of 0 (the reset value) released every 1529-byte frame
       at once, and an AxC packet behind it waited 283 cycles.
     - low
     - The check refuses an enabled non-AxC flow whose maximum wait is below
       the shortest period of the port.
     - ``unit_sch_gap`` (VSD maximum wait 0 on the other link)
   * - 19.6
     - The commit logic could read the check result before the pass over a
       table written just before COMMIT had finished.
     - low
     - The commit logic reads the result 128 or more cycles after it takes
       the COMMIT write.
     - ``unit_sch_gap`` checks every result 64 cycles after the last table
       write; the commit logic side is not tested yet
   * - 19.7
     - The port time left out the preamble and gap, so a 1529-byte frame
       took 285.0 cycles instead of 282.8.
     - low
     - Port times include 20 bytes per frame, and a packet is charged 11
       beats of overhead.
     - Not written yet

