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
     - ``load_full``, ``load_full_cross``, ``load_full_stagger`` and
       ``load_full_long`` measure the word latency of every AxC packet at
       four links of 10 Gb/s, and ``load_full_nbf48`` in ``make test-long``
   * - 2
     - 32 AxC at 10 Gb/s with 1500-byte payloads need 314 basic frames of
       ring, about 200 fit in 64 KB.
     - high
     - The limit ``D - N_bf - margin`` is stated and validation refuses an
       N_bf that does not fit D. Listed as a known limit.
     - ``load_jitter`` at 40 us of delay variation with loss and
       duplication; a test beyond the limit is not written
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
       in ``cj_pkt_sva``, ``pkt_page_own`` (``make formal``)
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
     - ``load_burst``, ``unit_pob_rate256``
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
     - The guard band now works on AxC slack: a non-AxC frame may start up
       to S cycles before the next close, and the port gap check refuses
       placements that leave no gap for it. Reviewed again, see below.
     - Guard assertions in ``cj_sch_sva``, ``unit_sch_gap``,
       ``load_gap`` for the PORT_GAP refusal of long control frames,
       ``load_full_long`` with 1518-byte fast C&M frames

Changed architecture
--------------------

Every later change to the architecture got the same review, from the
requirements and this specification alone. Rows 20 to 22 are faults found by
reading the changed plan. The rows after them were found by reviewing the
fixes for findings 19 to 22: the slow C&M first-segment rule and reassembly
window (23 to 29), the pipelined playout writer (30 to 34), the guard band
on AxC slack with its port gap check (35 to 41), and the charge of control
frames at their configured sizes in that check (42 to 48). The specification was fixed
before the RTL, except that a first version of the pipelined writer was
written while its review was under way and was changed afterwards.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 20
     - The two playout banks added RAM bandwidth, but the writer still took
       one packet at a time, about 61 cycles for a 256-byte payload against
       55.9 cycles of port time. After a 40 us hold a link's burst left the
       writer about 1,630 cycles behind, about 7.7 KB against the 4 KB
       receive buffer, and about 12 good packets were dropped.
     - high
     - The writer overlaps packets: the next packet's window decision and
       validity read run while the current one streams, the last written
       word is forwarded into the next head merge, and the two oldest
       queued words are written in one cycle when they fall in different
       banks.
     - ``unit_pob_rate256``, ``unit_pob_rate1500``, ``load_burst``,
       ``pob_pipe`` (``make model``)
   * - 21
     - Validation accepted ``P_cm`` = 64 with a longest slow C&M body of
       4,000 bytes. A 2,112-byte frame sent in order was dropped at its 33rd
       segment, and that segment, which carries E, went to the framer alone
       with a fresh FCS.
     - high
     - A commit is refused (SCM_SEGS) when ``ceil(longest/P_cm)*P_cm``
       exceeds 2048, which also keeps a frame within 32 segments.
       Reassembly sends only runs from F to E, so no drop leaves a partial
       frame behind.
     - ``unit_hdlc`` frames of 32 and 33 segments at ``P_cm`` = 64,
       ``scm_seg32``, ``scm_seg33``, and ``cmt_refuse`` for the refused
       commit

   * - 22
     - After a receive-side reset, or with egress started while the far end
       was sending, the first segment taken was the middle of a frame (501 of
       500, 501, 502 E), and 501 and 502 went to the framer as a frame with a
       good FCS.
     - high
     - The first segment of a frame carries F (extended header bit 16).
       Reassembly sends only runs from F to E and, after a reset and after a
       drop that empties its window, discards segments until one with F
       arrives. Discards count as HDO_REASM, once for
       each frame they belong to.
     - ``unit_hdlc`` reset in mid-frame and the 501, 502 case,
       ``reset_core``, ``scm_reset_tail``

   * - 23
     - A segment of a third frame dropped the frame in progress while it
       waited for a reordered segment. Above 1.6 Mb/s two short frames pass
       in 40 us, so this happens inside the specified reordering.
     - medium
     - The window holds every frame within its 32 numbers and the ring
       space. The number of places, ``floor((16384 - L)/P_cm)``, stays a
       stated limit (see 27).
     - ``unit_hdlc`` third-frame case

   * - 24
     - With nothing held and the head at 1000, the far end shed the link or
       lost 40 packets, and the next segment (1040, F) had no defined
       outcome. Waiting hung the input and discarding lost every later
       segment. A far-end sequence restart did the same.
     - high
     - A segment outside the window of an empty window is judged as if
       reassembly waited for a first segment, so 1040 with F starts a new
       window. A restart within 1024 below the head loses up to 1024
       segments as HDO_DUP, stated as the price of never sending a late
       repeat twice.
     - ``unit_hdlc`` jump of 40 numbers into an idle window and a far-end
       restart

   * - 25
     - After a drop the head moved but the place addresses did not, so with
       11 of 10, 11, 12 E lost the next frame (13, 14 E) was played from the
       dropped frame's bytes with a fresh FCS.
     - high
     - The window start advances by ``m*P_cm`` whenever the head moves by
       ``m`` and segments stay held, and returns to the end of the last
       frame handed over only when nothing is held. Free space is stated
       from that start.
     - ``unit_hdlc`` lost middle segment followed by a whole frame

   * - 26
     - With 11 lost and 13 reordered by 35 us, the drop of 10, 11, 12 E
       emptied the window because no F was held, and 13 then counted as a
       repeat. A frame that arrived whole within the reordering was lost.
     - medium
     - A drop moves the head one past the lowest held E when no F lies up to
       it, keeps the later segments and restarts the reorder time. Only
       without such an E does it look for the next held F. A drop counts
       once, whatever it discards.
     - ``unit_hdlc`` lost middle segment with the next first segment late

   * - 27
     - The third-frame limit ignored the line side, which shares the ring. A
       2000-byte frame waiting for the line at ``P_cm`` = 1024 leaves two
       places, and a third short frame dropped the frame in progress.
     - medium
     - The ring now holds 16384 bytes, so the window has
       ``floor((16384 - L)/P_cm)`` places, 10 at ``P_cm`` 1500 with nothing
       on the line side and 9 with a 2048-byte frame waiting for the line.
       A third frame no longer drops the frame in progress at any accepted
       ``P_cm``. Places of ``P_cm`` bytes still keep addresses independent
       of incomplete frames, so a run of more short frames than places
       behind a late segment still does, and that limit is stated.
     - ``dr27_third_frame``, ``unit_hdlc``

   * - 28
     - SCM_SEGS at ``32*P_cm`` refused less than the ring needs.
       ``P_cm`` = 1500 with a longest body of 4000 was accepted, and every
       frame over 3000 bytes was dropped.
     - medium
     - The refusal is ``ceil(longest/P_cm)*P_cm`` above 2048, and the
       software rule it replaces is gone.
     - ``scm_seg33`` (a 2112-byte body at ``P_cm`` = 64)

   * - 29
     - A peer that leaves the former zero bits at zero never sets F, and no
       slow C&M frame of it gets through.
     - low
     - The interface chapter states that F is specific to this block and
       what a peer without it sees. No mode bit is added.
     - ``unit_hdlc`` and ``hdlc_reasm_once`` check that segments without F
       are discarded and counted while reassembly waits for a first
       segment

   * - 30
     - Pipelined writer: 32 containers of N_c 16 with N_bf 128 close together
       and arrive back to back at 55.9 cycles; one slot write per cycle
       needs 163 cycles per packet and the 4 KB receive buffer overflows.
     - high
     - The validity RAM is four banks by slot, and the close stage sets up
       to four slots per cycle. The remaining limit (about 200 slots per
       256-byte packet) is a known limit.
     - ``unit_pob_slots``

   * - 31
     - Pipelined writer: the hand-over was stated two ways, and a run that
       waited for the close stage was in neither stage the duplicate
       compare looks at, so a copy of it was accepted uncounted.
     - medium
     - One rule: a run enters the close stage as soon as it is free, and
       the stream stage takes the next run only after the current one is
       in the close stage. The pipeline model uses the same rule.
     - ``pob_pipe`` (``make model``), ``unit_pob``

   * - 32
     - Pipelined writer: entries of the previous run still queued were
       counted as written words of the next run, so a slot could be set
       valid before its words were written.
     - medium
     - The run records the queue pushes before its first word and counts
       only retirements past that number.
     - ``pob_pipe`` (entries tagged by run), ``unit_pob_slots``,
       ``unit_pob_rate256``, ``a_write_once`` in ``cj_pob_sva``

   * - 33
     - Pipelined writer: a packet decided before the reader fetches its
       position and written after it is neither late nor a duplicate, and
       the interface still said writer and reader never meet on a slot.
     - low
     - The interface gives the outcome (accepted, the position counted lost
       and never played) and the bound from arrival to decision.
     - ``dr33_writer_reader``; the unit testbench refuses stimulus inside
       that bound

   * - 34
     - Pipelined writer: the time from decision to last validity write was
       given as 400 cycles, which does not hold for large N_bf, and D = 2
       is not a legal window.
     - low
     - The bound is stated as two runs with their close against 2D, with
       the smallest window D = 3.
     - Arithmetic in the playout chapter. ``pob_window_set`` and
       ``pob_window_once`` (``make formal``) run at the smallest windows,
       D 3 and 4

   * - 35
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

   * - 36
     - Two commits in flight on one port were each checked against the
       other's old bank, and the port ended with six 1528-byte packets in a
       1497-cycle period.
     - high
     - Not fixed in hardware, because the scheduler does not see the commit
       state of other links. The specification requires software to commit
       links that share a port one at a time.
     - Software rule, not tested

   * - 37
     - With short non-AxC frames G went negative, and a single link with
       N_bf = 1 and twelve 200-bit containers passed while it needed 185.5
       of 149.7 cycles.
     - medium
     - Every run must fit in its period, and the free time must reach k
       times ``max(G, 0)``.
     - ``unit_sch_gap`` (twelve and six 200-bit containers at N_bf 1)

   * - 38
     - Ports with links of different N_bf were refused, though they were
       lightly loaded (one 240-bit AxC at N_bf 8 and one at N_bf 16).
     - medium
     - Different N_bf are allowed. The free time is taken over the shortest
       period and must hold twice the number of runs plus one gaps.
     - ``unit_sch_gap`` (N_bf 8 and 16 on one port)

   * - 39
     - A maximum wait of 0 (the reset value) released every 1529-byte frame
       at once, and an AxC packet behind it waited 283 cycles.
     - low
     - The check refuses an enabled non-AxC flow whose maximum wait is below
       the shortest period of the port.
     - ``unit_sch_gap`` (VSD maximum wait 0 on the other link)

   * - 40
     - The commit logic could read the check result before the pass over a
       table written just before COMMIT had finished.
     - low
     - The commit logic reads the result 128 or more cycles after it takes
       the COMMIT write.
     - ``unit_sch_gap`` checks every result 64 cycles after the last table
       write; the commit logic side is not tested yet

   * - 41
     - The port time left out the preamble and gap, so a 1529-byte frame
       took 285.0 cycles instead of 282.8.
     - low
     - Port times include 20 bytes per frame, and a packet is charged 11
       beats of overhead.
     - ``dr41_port_time``

   * - 42
     - Two links of the N_bf 10 example with 1529-byte VSD segments on both
       and aligned framers. The segments fall due together and only one gap
       per period was guaranteed, so with a maximum wait of 1600 cycles the
       second one was forced out and an AxC packet left about 334 cycles
       after its ingress beat.
     - high
     - The maximum wait must be at least ``max(1, m)`` periods, m being the
       number of enabled non-AxC flows on the port whose longest frame
       exceeds S.
     - ``unit_sch_gap`` (maximum waits of 2994 and 2995 cycles in the
       example, 25156 and 25157 at full load)

   * - 43
     - The map steered 1500 VSD bytes per hyperframe to a flow with V 640,
       and the check charged 669-byte frames for 1529-byte ones.
     - medium
     - No hardware change, because the packetizer already closes a packet
       at ``min(K_hf * V, 1500)`` bytes, or a segment at the segment size or
       the rest of V, and does not send the surplus. The interface chapter
       now says so, and that a flow with V, K_hf or a needed segment size at
       zero sends nothing.
     - ``dr43_vsd_surplus``

   * - 44
     - GUARD, PORT_RATE or BF_CYCLES written after an accepted commit took
       the gaps away from a running port with nothing refused or reported.
     - medium
     - Not fixed in hardware. Software changes these words only while every
       link with that primary port has ingress disabled, and commits again.
       Listed as a known limit.
     - Software rule, not tested

   * - 45
     - The register example placed all 32 containers of a link at one
       phase, where A and S must be 0 by the latency rule. With a placement
       that meets the rule (S = 37) the 11-beat charge per packet allowed
       frames of only 348 bytes at full load, where the wire leaves room for
       about 1180.
     - medium
     - A packet above 280 bits is charged 7 beats of overhead and a padded
       one 11. The example now uses groups of two and three packets with
       GUARD 85 and accepts frames up to 1172 bytes.
     - ``unit_sch_gap`` (280 and 288-bit packets at the period limit, the
       example placement at 1172 and 1173 bytes)

   * - 46
     - A fast C&M frame longer than the burst had no stated outcome, and a
       policer that waited for tokens would block the path for good.
     - medium
     - The specification states that such a frame is dropped whole at its
       last byte, takes no tokens and counts in FCI_POLICE, which is what
       the bridge already did.
     - ``dr46_fcm_over_burst``

   * - 47
     - The policer exception named the bank flip, while the policer follows
       the ingress bank from h. A burst lowered together with 32 more
       containers let one frame of the old burst through.
     - medium
     - The policer compares each frame against the burst in force as well
       as the bucket, so no frame above the new burst is admitted, and the
       exception is gone.
     - ``dr47_policer_burst_change``

   * - 48
     - The bank that gives a held frame its maximum wait was not stated, so
       between h and the flip the old value could apply.
     - low
     - The guard takes the maximum wait from the ingress bank, which changes
       at h, and the interface chapter says so.
     - ``dr48_wait_bank`` (a 1200-byte fast C&M frame held between h and
       the bank flip leaves after the lowered wait of the new bank)

Review of the changed specification
-----------------------------------

Rows 49 to 59 came from one reviewer who read the requirements and the
changed specification, without the RTL. We checked each case against the
RTL and wrote down what the block does. Two of them (49 and 54) needed a
hardware change. Finding 54 is fixed in the policer toward the framer, and
finding 49 is still listed as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 49
     - A commit with h one hyperframe ahead of EGR_HF and D of 1024 was
       accepted after packets of h had arrived. Those of a container whose
       length changed were checked against the active bank, counted
       RX_BAD_HDR and dropped, about 22 packets of container 0.
     - medium
     - Not fixed in hardware, because the LABEL check does not look at D.
       Software writes COMMIT while EGR_HF is more than ``ceil(D/256) + 1``
       hyperframes before h, and the interface chapter gives the outcome
       when it does not. Listed as a known issue.
     - ``dr49_late_commit`` (the rule broken with four packets of h in the
       new length arriving before COMMIT)
   * - 50
     - Two links with one local MAC and RoE EtherType and the flow_ids split
       between them counted every frame of the second link as a bad header
       of the first. A frame with the RoE pair of one link and the fast C&M
       source address of another had no stated outcome.
     - medium
     - The specification states what the parser does. A frame goes to the
       lowest-numbered link that matches it as RoE and is judged there
       alone, a RoE match wins over fast C&M, and software gives every link
       its own pair.
     - ``dr50_shared_pair``
   * - 51
     - A 254-byte fast C&M frame from the framer fills 258 bytes of the TX
       buffer and needs two pages, while the page rule counted one.
     - medium
     - For fast C&M, n is ``max(60, L) + 4``, which is what the bridge
       writes. A 252-byte frame takes one page and a 253-byte frame two.
     - ``dr51_fcm_pages``
   * - 52
     - PKT_SHED and LINK_CNT 12 and 13 had no index in the specification, so
       the drop precedence and the shed rule could not be checked.
     - medium
     - The registers chapter lists LINK_CNT 0 to 23 with the event of each.
     - ``dr52_link_cnt_index``
   * - 53
     - A late packet of the old bank with a changed length, arriving just
       after the commit completed, was to be checked against a bank that no
       longer exists, and the count depended on its arrival cycle.
     - low
     - The interface chapter states that after completion every packet is
       checked against the new active bank, so such a packet counts
       RX_BAD_HDR and not LATE.
     - ``dr53_late_old_bank``
   * - 54
     - With the egress fast C&M burst lowered from 1518 to 128 at h and a
       full bucket, a 600-byte frame could pass, because the bucket alone is
       compared.
     - low
     - The policer toward the framer compares each frame against the burst
       in force as well as the bucket, as the ingress policer does (47).
     - ``unit_fcm_egr_burst`` (a 600-byte and a 1518-byte frame judged in
       the cycle the burst drops to 128)
   * - 55
     - With four 64-byte frames queued toward the framer, a fifth frame
       ending while the head frame's last word was read could be read as
       kept or dropped.
     - low
     - The frame count is taken in the cycle the last byte is written, the
       read-ahead is stated, and a row of requests that meet makes the
       outcome free over the head frame's last 32 bytes.
     - ``dr55_fco_head``
   * - 56
     - A packet that asked for a page while pages were returning, or while
       a shed link drained, could count PKT_NOPAGE, PKT_SHED or be kept.
     - low
     - A request fails exactly when the pool is empty, and the outcome is
       free while pages are on their way back (requests that meet). A
       packet of a shed link still takes pages and counts PKT_SHED at its
       close unless a page request failed first, because that is what the
       packetizer does.
     - ``dr56_page_return``, ``dr56_shed_drain`` (a link shed with the pool
       empty and frames queued)
   * - 57
     - TX_HELD counted a frame taken while "both rules would hold it",
       which left a frame with only one condition failing open.
     - low
     - The text says at least one of the two conditions fails, which is
       what the guard counts.
     - ``dr57_one_condition`` (frames held only by the close estimate, with
       no AxC descriptor ever queued)
   * - 58
     - One section decided an underrun when the beat was taken and another
       when it was queued.
     - low
     - The framer streams section now refers to the builder rule, where
       the decision is made when the beat is queued.
     - ``dr58_underrun_queued``, ``regs_bld_underrun``
   * - 59
     - A flipped BFN byte at HFN 149 counted three times by the text,
       because of the increment between the two hyperframes.
     - low
     - The tracker checks the whole 12-bit BFN once per hyperframe, so a
       corrupted BFN counts exactly twice, also across an increment. The
       interface chapter now says so.
     - ``dr59_bfn_flip_step``

Found in the RTL
----------------

Rows 60 and 61 were found by reading the RTL against the playout chapter,
which did not mention the limits.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 60
     - The playout reader stopped taking requests while three flow events
       waited for the counter unit. With every source busy the unit serves
       one playout buffer every 9 cycles, while 32 lost AxC flows make 32
       LOST events per basic frame of 149.7 cycles. In the unit testbench
       the reader was 55,310 cycles late after 400 basic frames. At the top
       level such a stall underruns the builder, whose lap restart then
       discards the ring.
     - high
     - LOST is merged per flow into 8-bit counts that a sweep hands over as
       one event with an amount, so the readers are never held by the event
       path. The playout chapter gives the bound.
     - ``unit_pob_events``, ``a_readers_not_held_by_events`` and
       ``a_lost_count_room`` in ``cj_pob_sva``, ``unit_reg_fcnt_rr``
   * - 61
     - A merged LOST count of 8 bits that reached 255 held, and further
       misses of its flow were dropped uncounted. Only an assertion on a
       bound of about five pending stood in the way, and that bound did not
       hold for a flow asked many times per basic frame while the sweep waited on
       the other flows. In ``unit_pob_lost_worst`` the count of flow 0
       reached the limit and ``a_lost_count_room`` failed.
     - medium
     - The counts are 10 bits, sized from the worst-case round of the
       sweep, an event carries at most 255 and the sweep stays on a flow
       until its count is empty. The playout chapter gives the bound.
     - ``unit_pob_lost_worst``, ``a_lost_count_room`` in ``cj_pob_sva``

Slow C&M reassembly change
--------------------------

The slow C&M receive path was changed so that a waiting segment no longer
holds the port's parser: the reassembly ring grew to 16 KB, the line side
queues 32 complete frames, and a segment that would wait while the head is
complete and the queue is full is discarded. One reviewer read the
requirements and the changed chapters after the change had been built and
reported rows 62 to 68. Rows 62, 63, 65, 66, 67 and 68 are fixed, and each
has a test that fails on the RTL before the fix. Row 64 was fixed later by
the slow C&M input queues (rows 75 to 80).

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 62
     - P_cm 64, one-segment frames sent in order while the egress timeline
       has not started. Frames 0 to 31 fill the line queue, 32 to 63 fill
       the window, and every later segment is discarded without a count.
       When the line starts, the head drains to 64 and the next segment
       opens a new wait for a first segment, so thousands of frames are
       lost with HDO_REASM, HDO_DUP and SEQ_GAP at zero. With the line
       running, two discarded one-segment frames followed by a stored one
       give one count for two lost frames.
     - high
     - A segment discarded for a full queue counts at once, by the same
       run rule as a discard while waiting for a first segment. The
       highest discarded number is kept, and every number discarded up to
       64 ahead of the head while the window holds segments, so a drop of
       a frame with a discarded segment does not count again. The
       interface chapter states that segments of a link whose egress
       timeline has not started are discarded and counted.
     - ``hdlc_discard_stopped`` (both cases), ``hdlc_queue_race``,
       ``unit_hdlc``
   * - 63
     - HDO_REASM is not one count per lost frame. After a core reset 500 F,
       501 and 502 E arriving as 501, 500, 502 count twice. A window of 20 F
       and 21 whose 22 E and 23 F are lost counts once for 20 to 22, and
       24 and 25 of the next frame are then discarded without a count.
     - medium
     - A segment without F is exempt only when its number is the one after
       the last dropped or discarded number, a drop of a frame with a
       discarded segment does not count, and a segment below the first
       head after a reset counts as a lost frame rather than a repeat. The
       interface chapter gives the rule and the two cases that still
       miscount: a gap never seen, and a lost E next to a lost F with
       segments held on both sides, which is the 20 to 25 case when 24 and
       25 arrive before the drop.
     - ``hdlc_reasm_once`` (501, 500, 502 after a reset, and a segment
       without F after a drop that it does not follow), ``scm_fast``
   * - 64
     - The first word of a segment is taken within 256 cycles, but that
       bound is per segment. One link's segments from both ports, or four
       links' segments each forcing 16 drops at P_cm 64, hold a port's
       parser for 512 to 1,024 cycles, which brings up to 5,560 bytes into
       its 4 KB receive buffer, and frames of every link on the port are
       dropped as RX_OVERFLOW.
     - medium
     - Fixed. Each link has an input queue per port in the parser, which
       takes every slow C&M word in the cycle it is shown, so the slow C&M
       path holds a port's parser for 0 cycles. A segment that finds no
       room is queued as a cut header, discarded by reassembly and counted
       once per frame.
     - ``cj_prs_hold_sva`` in every top-level test, ``unit_prs_cmq``,
       ``hdlc_cut``, ``scm_hold_load``, and ``dr64_both_ports`` and
       ``dr64_four_links`` under full load (both also pass on the RTL
       before the fix, so they guard the bound but did not show the
       overflow)
   * - 65
     - A segment judged with a complete head and a full queue while the line
       side frees a queue entry in the same window of up to 256 cycles can
       be discarded or kept, and the interface chapter does not say which.
     - medium
     - The queue state is the one of the judgement cycle, two cycles after
       reassembly starts on the first word, as the interface chapter
       states under line queue and parser. A frame the line starts in that
       cycle or later does not save the segment.
     - ``hdlc_queue_race`` checks that every frame is sent whole or
       counted once while the line frees entries at random cycles
   * - 66
     - Clearing and setting CTRL[1] with 32 frames queued and a frame half
       sent on the line has no stated outcome for the rest of that frame,
       the queued frames and the window, and the receive-side reset of row
       22 is not defined in the interface chapter.
     - medium
     - When a running timeline stops, the line, queue, window and ring are
       emptied, the frame on the line, the queued frames and the frames
       held in the window count once each, and reassembly waits for a first
       segment as after a core reset.
     - ``hdlc_egress_stop``; ``egress_restart`` restarts egress with slow
       C&M idle only
   * - 67
     - A map above the 0.25 bytes per cycle of the transmit line is
       accepted, and at 0.5 bytes per cycle the ring fills in about
       65,536 cycles without any delay variation, after which frames are
       discarded continuously. The ring sizing counts frame bytes, while
       the line side holds whole places.
     - medium
     - A commit with egress enabled is refused with SCM_RATE (13) when the
       map carries more than BF_CYCLES/4 slow C&M bytes per hyperframe. The
       ring sizing is restated in places at 0.25 bytes per cycle.
     - ``cmt_refuse_scm_rate`` (a map above the line rate refused, one at
       the rate accepted), and the commit-rule model of every load test
   * - 68
     - A frame whose last segment was discarded for a full queue makes the
       head wait the whole reorder time for it, which keeps the line queue
       full and makes the next discard likely.
     - low
     - An incomplete frame at the head is dropped at once while the head
       is at or below the highest discarded number, or a number within 32
       of the head was discarded.
     - ``hdlc_discard_head``

AxC close order change
----------------------

The per-link order queue that serves AxC packets in close order was reviewed
before its RTL was written. One reviewer read the requirements and the
changed chapters and reported rows 70 to 74. Row 69 is the fault that the
change fixes.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 69
     - AxC packets of a link took turns by flow, so a packet that closed
       first could leave after later packets of its port (load tests: 219
       to 238 cycles against 200).
     - high
     - AxC packets leave each port in close order from a per-link order
       queue.
     - ``unit_sch_order``, and ``load_full_stagger`` and ``load_full_long``
       with the placement rule of the register chapter (worst 185 cycles).
       ``load_full`` keeps the consecutive phases of the older example and
       still misses at 219 cycles, because counted from the close beats its
       third packet of a group waits 154.4 cycles. The GUARD 200 loads of
       ``make test-long`` were not run
   * - 70
     - Head stamps compared pairwise modulo 65,536 form a cycle when three
       heads on one port lie 19,000 cycles apart (after a 40,000-cycle
       ``tx_tready`` stall), so no link is oldest and AxC on that port stops
       for good.
     - high
     - Each head keeps an age that counts up from its stamp and stops at
       65,535, and ages are compared unsigned. The order is total, so a
       link always goes first.
     - ``a_close_order`` in the scheduler checker. No test stalls a port for
       40,000 cycles with three links queued
   * - 71
     - Two requeues of one link that change only the pointers and the head
       register lose the first requeued entry, and a later reload reads a
       stale word.
     - high
     - A requeue writes its entry into the RAM in front of the head as well
       as into the head register, so the RAM holds every entry from the
       head to the tail. The flow queues serialize enqueue, dequeue and
       requeue, so a push never meets a pop or a requeue of the same link.
     - ``unit_sch_order_failover``, ``unit_sch_order_shed``, and the
       checker's copy of the order queues in every bench. The formal proof
       still covers the flow queues only
   * - 72
     - On a port loaded beyond its rate (four links after a failover
       without shedding) AxC is always takeable, so control frames never
       leave, which undoes row 5.
     - high
     - A control frame that the guard let go at its maximum wait and that
       holds tokens goes ahead of AxC. Other control frames follow AxC.
     - ``port_fail_load_bp``. The 175 % case with a check of control
       delivery is not written
   * - 73
     - The close-to-port depth D of 48 cycles was kept although the take
       path changed, and the GUARD example has 0.1 cycle of margin.
     - medium
     - None. A push into an empty order queue loads the head and its age at
       the edge that set the flow's nonempty bit before, and the three pick
       stages are kept, so a lone packet takes as many cycles as before.
     - ``unit_sch_order_lone`` compares the handover-to-``tx_tvalid`` time
       of a lone packet with the figure of the previous scheduler
   * - 74
     - The interface said both that a frame at its maximum wait is taken
       regardless and that control is taken only when no AxC can be, and a
       wait for the oldest link let control into the back slot.
     - low
     - The interface gives one class order. A control frame without a
       release and tokens is taken in any cycle in which no AxC packet can
       be taken, including the few cycles of such a wait.
     - not tested by a directed case

Slow C&M input queue change
---------------------------

The input queues of row 64 were reviewed before their RTL was written. One
reviewer read the requirements and the changed chapters and reported rows 75
to 80.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 75
     - P_cm 1500, segment A0 on port 0 and B0 and B1 back to back on port 1
       one cycle later. B0 waits for A0, and when B1 arrives at cycle 286
       the 256-word data area has at most 160 free words, so B1 is cut and
       a good frame is lost. The sizing gave no exact service time.
     - medium
     - The data area has 512 words and the queue 64 entries, 48 of them
       for whole segments. The interface chapter gives the service time
       (``n + 4`` cycles and 2 per head move) and shows that both ports at
       their line rate can cut the fifth segment of a port, 12 KB against
       the 5750 bytes that 40 us can bunch.
     - ``unit_prs_cmq`` (the A0, B0, B1 case and the same-cycle variant
       with a follower on each port)
   * - 76
     - Segments queued when the egress timeline stops were judged after the
       clear. A continuation of a frame counted at the stop counted again,
       and a complete frame queued behind it was sent to the framer after
       the restart.
     - medium
     - Segments read from the stop until both queues of the link are empty
       are discarded and counted like cut segments, and the clear makes the
       number after the highest held number the last one dropped.
     - ``hdlc_cut`` (egress stop with segments waiting, among them a
       continuation of a held frame)
   * - 77
     - The receive-buffer margin was said to stay with the playout and
       fast C&M outputs, but nothing bounds them. Link 0's 1500-byte AxC
       packets arriving back to back on both ports are served every 397.8
       cycles against 284.8 per port, and after about six packets per port
       every link's frames are dropped as RX_OVERFLOW.
     - medium
     - Not fixed, because the playout writer is outside this change. The
       interface chapter no longer claims the margin for the other outputs
       and the two-port case of one link stays a limit of the playout
       buffer.
     - ``regs_rx_overflow`` (one link's packets back to back on both ports
       at the beat rate, drops counted within the model's bounds)
   * - 78
     - A segment lost at the queue counted at once for every segment, also
       for a repeat, and both queues of a link could lose a segment in one
       cycle with one pulse for both.
     - medium
     - Each port has its own lost pulse, and reassembly adds every pulse
       to HDO_REASM one per cycle. A frame can count more than once after
       a queue has run out of entries, and the interface chapter says so.
       A record of lost numbers judged by reassembly was not built, because
       losing needs 64 entries queued, beyond the window and line queue.
     - ``hdlc_cut`` (pulses on both ports together with a reassembly
       count), ``unit_prs_cmq`` (lost pulses with the reader stopped)
   * - 79
     - No bank rule for P_cm on the receive side, and a segment queued
       before a commit that changes P_cm can be judged and placed with the
       new value, so a held frame can be sent with wrong bytes.
     - medium
     - Not fixed in hardware. The interface chapter states that
       reassembly uses the P_cm of the builder's bank and that software
       changes P_cm only while egress is disabled.
     - Software rule, not tested
   * - 80
     - A cut header carried no length, so the length rule could not be
       applied to a cut segment.
     - low
     - The cut header carries the payload length, and a cut segment of a
       wrong length is handled as a segment of that length.
     - ``hdlc_cut`` (a cut segment shorter than P_cm without E)

Grid after a resynchronization
------------------------------

This fault was found in the specification against the RTL, not by a review
of a change. The fix follows the interface chapter, so it changes no
architecture.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 81
     - After a resynchronization the gather started its packet grid again
       at the hyperframe where the tracker resumed, while the interface
       chapter counts it from the activation hyperframe. At N_bf 28 a
       resume 768 basic frames after the origin put every packet of the
       link 12 basic frames off the grid, its closes moved against the
       other link of its port, and that link had 666 of 871 AxC packets
       above 200 cycles (worst 2,405).
     - high
     - The gather keeps the grid and the method 1 block count of the
       activation hyperframe across a resynchronization. A grid keeper
       reduces the frame distance from the last position modulo N_bf two
       bits per cycle while the restart is held.
     - ``unit_axg`` (resynchronizations at N_bf 28 and 32, across the
       position wrap and with method 1 blocks) and ``resync_grid_load``
       (full load with the placement rule of the register chapter, a jump
       of two packet periods on link 0, no AxC packet of the four links
       above 200 cycles)

Review of the landed design
---------------------------

The landed RTL, its chapters and its test results were read twice against
the requirements. Rows 82 to 84 come from the first reading. The faults of
the second reading are rows 69, 64 and 81 above.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 82
     - The gather closes each container after its last piece in the
       packet's last basic frame, while the placement, the port gap check
       and the guard's close estimate work by basic frame. With the
       consecutive phases of the register chapter's example, neighbouring
       containers of one phase close a few cycles apart and the third of a
       group waits up to 154.4 cycles, so GUARD falls to 85 and long frames
       find no gap. The worst latency is 219 cycles with short control
       frames, and the load with 1,518-byte frames is refused at N_bf 28.
     - high
     - Partly fixed. The placement rule of the register chapter spreads the
       containers of a phase over the basic frame, so successive closes of
       a port are about one packet's port time apart, and GUARD is set from
       the close beats. The port gap check and the close estimate still
       work by basic frame, so the check also accepts placements that miss
       the target. This is a known limit.
     - ``load_full_stagger`` and ``load_full_long`` meet 200 cycles with
       the placement rule. ``load_full`` and ``load_full_cross`` keep the
       consecutive phases and are listed known issues
   * - 83
     - A slow C&M segment that waits for its reassembly line holds the port
       parser's output, so AxC frames of every link on that port back up in
       the receive buffer and are dropped once it is full.
     - high
     - Each link has a slow C&M input queue per port behind the parser,
       which takes every slow C&M word in the cycle it is shown. A segment
       that finds no room is cut, discarded at reassembly and counted
       (rows 64 and 75 to 80).
     - ``scm_hold_load`` (one link's line outrun by a far-end burst while
       four links run the full load), ``cj_prs_hold_sva`` in every
       top-level test, ``unit_prs_cmq``
   * - 84
     - At a 450 Mb/s HDLC line with 40 us of delay variation the ring fills
       with frames waiting for the line, the window runs short of places,
       and half of the good frames are dropped.
     - high
     - The ring holds 16 KB, sized in places for 0.25 bytes per cycle with
       40 us of variation, and a commit with egress enabled is refused with
       SCM_RATE when the map carries more than that (rows 27 and 67).
     - ``cmt_refuse_scm_rate`` for the refusal, ``scm_fast`` for counted
       drops above the accepted rate. No test runs the highest accepted
       rate with 40 us of variation
   * - 85
     - Two links on an otherwise idle port at N_bf 10, placed and guarded by
       the rules (GUARD 142, 1,229-byte VSD and 1,218-byte fast C&M frames
       accepted by the port gap check). A 1,229-byte VSD segment starts 28
       cycles after the close of an AxC packet of link 1, and that packet's
       first beat leaves 257 cycles after its close. The guard holds a
       frame longer than the slack for 64 cycles after every close, so no
       such frame should start there.
     - high
     - Not fixed. The hold after a close does not cover these closes in the
       RTL, and the cause is not yet found. This is a known limit.
     - ``load_example_n10_short`` (listed known issue, 309 cycles)

Review of the bank change rule and the APB bridge
-------------------------------------------------

Two changes were read by a reviewer who had only the requirements and the
documents: an AxC packet open at a bank change is discarded with its
sequence number used, and the APB bridge became a four-phase handshake in
which a reset can only lower a level. Rows 86 and 87 were then checked
against the RTL. The bridge with both two-sample rules was read again in
the same way, and its RTL by a second reviewer (rows 96 to 99). A reading
of every RAM and flop array for words used before they are written found
row 100.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 86
     - T/8 = 1, B = 56, N_bf 8, one container ending at the last IQ byte.
       In 6 of 7 hyperframes one beat ends X 255 of ``h - 1`` and starts
       ``h``, and it is tagged with the new bank. Read literally, the rule
       discards the complete packet X 248 to 255, or cuts its last byte
       with the new bank.
     - medium
     - No RTL change. The gather splits the beat at its start-of-frame
       lane and cuts the lanes below it with the old bank, so the packet is
       sent whole. The interface chapter now says so.
     - ``unit_axg_bank`` (every lane offset at B=56, aligned beats at B=64)
   * - 87
     - N_bf 28, origin 0, last basic frame before a resynchronization at
       position 299, data again at X 0 of hyperframe 5, which is ``h``. The
       tracker made no bank decision at the beat where it took data again,
       so hyperframe 5 was mapped with the old bank and the count across
       the loss (packets from X 8), while egress and the far end used the
       new bank. With the egress already past ``h + L``, the commit
       completed inside X 0 and the gather took a new origin at X 1, a grid
       that no rule gives. The same held when ``h`` passed in the wait.
     - low
     - The tracker decides the bank at that beat as at every other
       hyperframe start, so the new bank and its origin start at X 0 of
       the hyperframe where data resumes. The interface chapter states
       that a bank change there takes precedence over the count across
       the loss.
     - ``unit_trk_bank``, ``unit_axg_bank``
   * - 88
     - N_bf 28, every container at phase 0, a commit at ``h`` = 5 that
       changes only the slow C&M bit order. X 0 of hyperframe 5 is basic frame 1280, 20
       modulo 28, so every container has a packet open from X 236 of
       hyperframe 4. The commit discards it, and the far end counts 20
       lost positions and one gap on every AxC flow, although no container
       changed.
     - high
     - Fixed. A commit that keeps N_bf, with ingress enabled in both banks,
       keeps the origin. A container whose enable, N_c, phase, method and
       method 1 block fields are the same in both banks keeps its open
       packet, and the far end writes an old-bank packet that reaches ``h``
       whole when the flow's enable, N_c and ring base agree in both banks.
       Only changed containers discard their open packet.
     - ``keep_phase_s1`` to ``_s4``, ``bank_open_n3_n6``,
       ``bank_open_n5_n7``, ``bank_open_n7_n4`` and ``commit_edge`` check
       every packet kept or discarded, sequence number and lost position
       against the model; ``unit_axg_keep``, ``unit_pob_commit``
   * - 89
     - Method 1 with ``k`` = 10 (blocks of four hyperframes) from an origin
       at hyperframe 0, and a commit at ``h`` = 5 that changes nothing of
       the container. The blocks then count from hyperframe 5, so the gather
       zeroes sample bits at the end of each moved block and sends the
       source's stuffing bits, and nothing counts it.
     - high
     - Fixed for every commit that keeps N_bf, which keeps the origin and
       the block count. A commit that changes N_bf sets a new origin, and
       for it the interface chapter gives the software rule (``h`` a whole
       number of blocks after the previous origin). Such a commit is not
       refused, and this is a known limit.
     - ``keep_m1_k9`` (block stuffing of k 9 across ``h``), ``unit_axg_keep``
   * - 90
     - A packet discarded at a bank change or a resynchronization uses a
       sequence number but counts in no transmit counter, so TX_PKTS and
       TX_DROP fall short of the numbers used. When the commit also
       disables the container, the far end sees no later packet and no gap.
     - medium
     - Not fixed, because a counter is a new register. The interface
       chapter states that the discard counts in none of the transmit
       counters. The far end counts the lost positions.
     - ``bank_open_n3_n6`` (TX counters and far-end gaps against the model)
   * - 91
     - pclk 100 MHz. ``rst_n`` falls and the next SETUP phase comes on the
       next pclk edge. Ready is still seen high, so the APB side raises the
       request and the access ends with PSLVERR only in its second to
       fourth cycle, where the register chapter said at once.
     - low
     - No RTL change. The register chapter gives the window: an access
       whose SETUP phase is on one of the first two pclk edges after
       ``rst_n`` asserts (three with a late synchronizer flop) ends with
       PSLVERR after at most three wait states, and every later access is
       refused in its first access cycle.
     - ``apb_reset_edges``, ``unit_apb_core`` and
       ``unit_apb_core_ready_late`` (SETUP on each of the first pclk edges
       after ``rst_n`` asserts, PSLVERR and the wait states checked)
   * - 92
     - The APB reset asserts while the engine executes a taken write, and
       the core reset asserts after it. The interleavings table said the
       access completes in the core as for an APB reset alone, but the
       core reset cuts it.
     - low
     - No RTL change. The interleavings table gives the core reset outcome
       for an access that the engine has taken when the core reset asserts,
       and the APB reset outcome otherwise.
     - ``unit_apb`` (both resets over every point of an access, the core
       reset 0, 1, 3 and 6 clk periods after the APB reset)
   * - 93
     - ``rst_n`` asserts within about 100 ps of the edge that raises
       ``eng_ack``. The clear reaches the engine first, so the answer
       registers can capture a mix of old and new bits, and ``eng_ack``
       shows a runt pulse. If ``u_core_sync`` captures the runt, the APB
       side returns the mixed word without PSLVERR.
     - low
     - The APB side takes the answer only when it sees the acknowledge high
       on two pclk edges in a row, which adds one pclk cycle to every
       access. A real acknowledge stays high until the request falls, and a
       runt is seen on one edge at most, so the access ends with PSLVERR and
       zero data. The bound checker holds the rule.
     - ``unit_apb_ack_runt`` (core reset 100 ps after the acknowledge
       rises, over 87 clk phases at pclk 13000 ps, with a mixed word forced
       into the answer registers)
   * - 94
     - T/8 = 1, B = 56, a commit with ``h`` = 6 whose BUSY rises at or up
       to three cycles before the start of hyperframe 3. The tracker, the
       parser, the builder and the playout writer compare ``h`` in
       pipelines up to three cycles deep and qualify the result with the
       BUSY of the current cycle, and the label register was loaded on the
       edge that raised BUSY. They compared against the previous label
       (zero after reset), so hyperframes 3 to 5 took the new bank. The
       tracker's decision at a lock beat had the same fault with its
       registered base.
     - high
     - The label register follows the LABEL arithmetic while a commit is
       checked, so it is settled hundreds of cycles before BUSY rises. The
       register checker requires ``h`` unchanged over the four cycles up to
       the rise of BUSY.
     - ``commit_edge`` (21 live commits whose COMMIT write completes from 2
       cycles before to 18 cycles after an ingress hyperframe start, with
       ``pclk`` at the core clock), ``a_label_ahead``
   * - 95
     - A hyperframe start that changes the counted BFN (HFN 149 to 0, or a
       received BFN correction), a broken sequence on the next cycle and a
       lock on the cycle after. The lock's label uses the new BFN, but the
       tracker's bank decision at that beat uses a base registered from the
       BFN one cycle older, 150 hyperframes lower. With ``h`` at the lock's
       hyperframe the switch is missed there and made at the next
       hyperframe start. Found by reading and then reproduced.
     - low
     - Fixed. The registered base is taken from the same BFN*150 as the
       lock's label, both from the counted BFN of the cycle before, and
       ``a_lock_base`` checks it at every lock.
     - ``dr95_lock_hfn_wrap`` and ``dr95_lock_bfn_fix`` (bank switched at
       ``h``, the 32 packets of ``h`` in the new N_bf and played);
       ``dr95_lock_hfn_wrap_late`` and ``dr95_lock_bfn_fix_late`` lock one
       cycle later
   * - 96
     - ``presetn`` asserts within about 100 ps of the pclk edge that raises
       ``apb_req``. The payload registers can capture a mix of the old and
       the new payload, and the request is a runt that ``u_req_sync`` can
       pass for one clk edge. The engine took a request on one high sample
       of ``eng_req``, so it ran the cut access once with the mixed payload,
       which can hit another register, such as a COMMIT with GO.
     - medium
     - The engine takes a request only when ``eng_req`` has been high on two
       clk edges in a row, which adds one clk cycle to every access. A runt
       is seen on one edge at most and is dropped, so the cut access runs
       not at all or with its own payload. The bound checker holds the
       rule.
     - ``unit_apb_req_runt`` (APB reset 100 ps after the request rises,
       over 87 clk phases at pclk 10000 ps, with a mixed payload forced),
       ``a_take_on_two_samples``
   * - 97
     - ``rst_n`` asserts within 900 ps before a pclk edge. The register
       chapter counted the window in which an access still waits from the
       ``rst_n`` pin, but ready falls at the bridge only after the reset
       synchronizer, the buffered reset net and ``eng_open``, so the access
       could end one cycle later than the chapter said.
     - low
     - The register chapter counts the window from the fall of ready at the
       input of ``u_core_sync``. The implementation notes list the reset
       assertion paths that the bridge assumes short, because no check
       times them.
     - ``apb_reset_edges`` (window in RTL, where the delay is zero). No run
       measures the assertion paths
   * - 98
     - Power-up with both resets, and a pclk far below clk. The interface
       chapter said the first access after a core reset is refused and the
       first after an APB reset waits, without the outcome of both, and the
       supported pclk range and a lower bound on pclk were given only in
       the implementation notes. A COMMIT cut by an APB reset left software
       no way to know whether to repeat it, and a repeat after a completed
       commit swaps the banks back.
     - low
     - The interface chapter gives the outcome of both resets and the pclk
       range once, without a lower bound, which the mechanism does not
       need. The register chapter gives the STATUS reading that decides
       whether to repeat a cut COMMIT, and when a partial write is refused.
     - ``unit_apb`` (both resets in either order). The pclk range and the
       STATUS rule have no test of their own
   * - 99
     - The bridge benches swept only the APB reset first with the core reset
       up to 6 clk periods later, less than one pclk period, and ran the
       answer runt at one clock ratio.
     - low
     - The sweep covers both orders, 0 to 700 clk periods apart, across a
       COMMIT-like execution and the acknowledge crossing, at four clock
       ratios, and fails if a case never cut an access.
     - ``unit_apb``, ``unit_apb_near_clk``, ``unit_apb_slow_core``,
       ``unit_apb_fast_pclk``
   * - 100
     - VSD flow with V 64 and K_hf 1, and a far end that sends a correctly
       addressed VSD packet with a 16-byte payload. The demapper checks the
       payload length of AxC packets only, and the playout writer copies the
       configured 64 bytes from its staging buffer, so bytes 16 to 63 of the
       slot hold the bytes of an earlier packet (after a reset, power-up
       values) and are played as valid. The same holds for Ctrl_AxC.
     - medium
     - Fixed. A VSD or Ctrl_AxC packet whose payload is not the length of
       its segment index and the flow's K_hf, V and SEG counts RX_BAD_HDR
       and is dropped, as an AxC packet is. ``cj_prs_len`` keeps those
       fields of both control flows per link and bank.
     - ``rx_vsd_short`` (RX_BAD_HDR on both flows, the hyperframe played as
       zeros and counted lost), ``rx_vsd_length_s1``, ``_s3``, ``_s5``,
       ``_s8``, ``rx_ctrl_length_s4`` and ``rx_vsd_long_s6`` (a short or
       long copy padded to 60 bytes), ``unit_prs_len``, ``unit_prs_cls_len``
   * - 101
     - A commit that only turns ingress off, with N_bf 28 and every
       container at phase 0, so each has a packet open from X 236 of ``h -
       1``. Every container would count as kept, but no basic frame comes
       after ``h``, so the kept packets never close and hold their pages.
     - high
     - Fixed. A container is kept only when ingress is enabled in both
       banks, and a commit that disables ingress discards every open packet
       at ``h``.
     - ``unit_axg_keep`` (ingress off and on again)
   * - 102
     - VSD with K_hf 2 and a packet over ``h - 1`` and ``h``. The far end
       leaves hyperframe ``h`` of an old-bank control packet invalid, also
       when V and K_hf do not change, so every live commit loses the VSD
       and Ctrl_AxC of ``h`` in such a packet.
     - medium
     - Fixed. An old-bank VSD or Ctrl_AxC packet that reaches ``h`` is
       written whole when the flow's enable, K_hf, V, ring base and RING_HF
       and the link's L are the same in both banks (``ct_same`` in
       ``cj_pob``). The interface chapter gives the rule once.
     - ``ctl_keep_s1`` to ``_s4`` (K_hf 2 and 3, h in the last and the
       middle hyperframe of the packet), ``ctl_cut_s1`` and ``_s2`` (RING_HF
       changed, the hyperframes from ``h`` on lost and counted),
       ``unit_pob_ctl_same``
   * - 103
     - V 600 and K_hf 3. The packetizer closes at 1500 bytes, a check
       against ``min(K_hf*V, 1500)`` takes the packet, and the writer copies
       1800 bytes from its staging buffer, so 300 stale bytes are played.
     - medium
     - Fixed. The length check asks for exactly ``K_hf*V`` bytes when V is
       1500 or less, so such a configuration loses every packet, counted as
       bad headers and lost hyperframes.
     - ``unit_prs_len``
   * - 104
     - Ingress and egress off, a commit that enables ingress with ``h`` =
       100 completes at once, and the tracker goes live at hyperframe 40.
       The origin was given both as the start of ingress and as ``h``.
     - medium
     - Fixed. The origin is X=0 of the first hyperframe the tracker takes
       after a reset or after ingress becomes enabled, and ``h`` is not
       used for it.
     - ``unit_axg_keep`` (ingress off and on again), ``loopback``
   * - 105
     - A kept container whose sent flow_id changes, with the far end
       moving its RXMAP entry to match. Packets of ``h`` carry the new id,
       and the far end's received flow map is that of its active bank, so
       they count RX_BAD_HDR until its commit completes.
     - medium
     - Not fixed. This holds for every flow_id change, kept container or
       not. Software gives the new flow_id a valid RXMAP entry in both
       banks before the commit.
     - No test
   * - 106
     - A commit that changes only a container's first bit. Each basic frame
       is cut with the first bit of its own bank, as with the method 3 mask,
       so discarding the open packet loses it for no reason.
     - low
     - Fixed. The kept test compares enable, N_c, phase, method and the
       method 1 block length and stuffing bits, the fields that the packet
       and the stuffing count carry from frame to frame.
     - ``unit_axg_keep``, ``keep_phase_s1`` to ``_s4``
   * - 107
     - A kept container whose packet spans ``h``, with a commit that
       changes the link's MAC addresses or primary port. Which bank gives
       the header and the port was not stated.
     - low
     - Fixed in the interface chapter. The header comes from the bank of
       the packet's first basic frame, and the port from the bank in force
       when the packet is sent.
     - No test changes the addresses or port of a kept container
   * - 108
     - The far end's whole-packet rule also compared the window D, which
       the playout chapter already requires to be equal in both banks.
     - low
     - Fixed. D is not compared.
     - ``unit_pob_commit``
   * - 109
     - T=160, B=64, 32 containers of 75 bits at N_bf 27, every basic
       frame's 40 beats back to back, and a live commit that changes every
       container (or N_bf). The restart flushes 32 open packets one per
       cycle and is held about 35 cycles, while up to two groups per beat
       arrive, so the gather's group queue of 32 entries overflows. A resume
       after a resynchronization walks every pair and is held 36 cycles.
     - high
     - Fixed. The group queue holds 128 groups. With every frame's beats on
       consecutive cycles, the restart frame late in its period and the next
       one early, the peak is 55 groups with the packetizer free, and 75
       when a fast C&M frame takes every other packetizer grant from the
       restart on, which stretches the flush to about 71 cycles. All 32
       packets of a link closing in one basic frame peak at 46.
     - ``unit_axg_bunch``, ``unit_axg_bunch_sweep_lo`` and ``_hi``,
       ``unit_axg_bunch_bp2`` and ``_bp3``, ``unit_axg_bunch_pkt``,
       ``_pkt2`` and ``_pkt_ahead``, ``unit_axg_close_all``,
       ``resync_bunch``, ``commit_bunch``
   * - 110
     - The restarts of 109 while the packetizer takes a gather word in only
       one cycle of two or three. Every discarded packet leaves as a drop
       word and the cut waits for word queue room, so the flush of 32
       packets holds the cut 50 and 68 cycles, and a 64-entry group queue
       peaks at 65 and 74 groups.
     - medium
     - Fixed with 109. The 128-entry queue takes both.
     - ``unit_axg_bunch_bp2``, ``unit_axg_bunch_bp3``
   * - 111
     - T=160, B=64, N_bf 1, one 64-bit container at first bit 0, and a
       resynchronization. The packet that closes in the first basic frame
       after the restart waits for the hold of the cut, up to 36 cycles
       with the packetizer free, so it leaves about 80 cycles after its
       closing beat against the 46 to 61 of the interface chapter.
     - medium
     - Stated in the interface chapter. A packet that closes in the first
       basic frame after a restart of the grid can leave later by the hold
       of the cut. The hold is as before the change to the group queue.
     - ``unit_axg_bunch`` prints the hold of every restart kind
   * - 112
     - T=160, B=64 and a framer that sends each basic frame's 40 beats at
       the start of its period. The close estimate of the guard assumes
       beats spread over the basic frame, so a container whose last byte is
       in beat 39 closes about 107 cycles before the estimate, a non-AxC
       frame can start in that time, and the AxC packet waits up to about
       S + 107 cycles.
     - medium
     - Not fixed. The interface chapter now says that the latency figures
       hold for beats spread evenly and that no A covers beats on
       consecutive cycles. It is a README known limit.
     - No test measures latency with bunched beats
   * - 113
     - A commit that moves the VSD ring to a new base and puts a container's
       ring at the old base. An old-bank VSD packet that arrives after an
       AxC packet of h is still written into the old ring, over valid slots
       of the container, and plays as IQ with no count.
     - medium
     - Not fixed in hardware. The interface chapter states that software
       must not place a pending-bank ring over a ring that another flow uses
       in the active bank while egress runs, and that the RING check looks
       at the pending bank alone. It is a README known limit.
     - No test
   * - 114
     - The far-end rule for a control packet that reaches h had no stated
       sender: which bank's K_hf, V and map the mapper uses for a packet
       open at h.
     - low
     - Fixed in the interface chapter. The packet is completed with the
       bytes of h under the new map and keeps the length and header of the
       bank it opened in.
     - ``ctl_keep_s1`` to ``_s4``
   * - 115
     - VSD with K_hf 1 and V 64, and a resynchronization at X 32 of
       hyperframe n. The packetizer has no resynchronization input, so the
       open VSD packet is completed with bytes 0 to 31 of the hyperframe
       where the tracker takes data again, and the far end plays those 32
       bytes in hyperframe n as valid. A segmented flow closes a short
       segment that the far end drops as a bad header.
     - high
     - Not fixed. The packetizer would discard the open control packet at a
       resynchronization, as the gather does for AxC. It is a README known
       limit.
     - No test; the resynchronization tests check AxC positions only
   * - 116
     - A live commit that changes L with the control flows unchanged. The
       builder switches control at ``h + L`` of the new bank and the control
       reader restarts its ring on any jump other than 0 or 1, so an L one
       higher plays source h twice and then as zeros, and a change of two or
       more, or any decrease, loses up to RING_HF - 1 stored hyperframes. If
       the map changes too, source h plays once with the old map.
     - medium
     - Not fixed. Software changes L only while egress is disabled. It is a
       README known limit.
     - No test
   * - 117
     - The demultiplexer's VSD and Ctrl_AxC queue of eight words has no room
       check. At nine pushes per basic frame and at most one packetizer
       grant per round of the four sources, the margin is one or two
       entries, and an overflow was not found.
     - low
     - Not changed. ``a_cb_overflow`` in the demultiplexer's checker stops
       any run that overflows it.
     - The load tests with every control flow
