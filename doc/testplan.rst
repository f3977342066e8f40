Test plan
=========

The tests of ``dv/tests.txt`` run on the top-level testbench ``tb_top`` and
on a few unit benches. Every test checks itself against the reference model
and ends with ``PASS``. We use cover points to show that the tests reach the
situations the block must handle, and line and branch coverage to find RTL
that no test runs.

Cover points
------------

The cover points are ``cover property`` statements in checkers bound into
the design (``dv/sva/cj_cover_*.sv``). Only ``tb_top`` compiles them.
Verilator counts each one once per cycle in which its condition holds. The
summary adds up the counts of every instance of a checker, so a point in a
unit that has one instance per link counts all four links.

``make coverage`` reads the counts from the merged coverage data and lists
every cover point with its count and the number of tests that hit it. A
cover point with a count of zero fails the coverage target in the same way
as a unit below 90 %.

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cover point
     - Covered when
     - Sampled in
     - Expected test
   * - ``c_tx_scm_odd_end_split3``
     - a slow C&M packet that ends a frame with a partial last byte is at
       least the third segment of that frame
     - ``cj_pkt_cls``, at the packet close
     - ``scm_split3``
   * - ``c_rx_scm_odd_end_split3``
     - a received slow C&M segment ends a frame with a partial last byte and
       lies two or more sequence numbers after the frame's first segment
     - ``cj_hdlc_egr``, at segment start
     - ``scm_split3``
   * - ``c_tx_hf_inside``
     - an AxC packet has S set and its first basic frame is not at X 0, so
       the hyperframe starts inside the packet
     - ``cj_pkt_cls``
     - ``hf_inside``
   * - ``c_ing_bfn_wrap``
     - the ingress hyperframe label steps from BFN 4095 HFN 149 to zero
     - ``cj_link``, ``trk_ing_hf``
     - ``bfn_wrap``
   * - ``c_egr_bfn_wrap``
     - the egress hyperframe label steps from BFN 4095 HFN 149 to zero
     - ``cj_link``, ``bld_egr_hf``
     - ``bfn_wrap``
   * - ``c_tx_seq_wrap``
     - a flow sends sequence number 0 after 2^31 - 1
     - ``cj_pkt_cls``
     - ``seq_wrap``
   * - ``c_commit``
     - a commit completes and a link swaps its active bank
     - ``cj_roe_top``, ``reg_act_bank``
     - ``loopback``
   * - ``c_commit_under_load``
     - a link swaps its active bank while the egress of the other three
       links runs
     - ``cj_roe_top``
     - ``cfg_change_axc``
   * - ``c_port_fail``
     - a port fails
     - ``cj_roe_top``, ``sch_port_failed``
     - ``port_fail_link``
   * - ``c_port_fail_mid_frame``
     - a port fails after it has sent the first beat of a frame and before
       the last
     - ``cj_roe_top``, TX port
     - ``port_fail_stall``
   * - ``c_link_moved``
     - a link changes port while a port is failed
     - ``cj_roe_top``, ``sch_link_port``
     - ``port_fail_link``
   * - ``c_port_restore``
     - a failed port is restored
     - ``cj_roe_top``
     - ``port_fail_load_mid``
   * - ``c_reset_in_traffic``
     - core reset is asserted while a link's egress runs
     - ``cj_roe_top``
     - ``reset_core``

Configuration and flows
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cover point
     - Covered when
     - Sampled in
     - Expected test
   * - ``c_width_8`` to ``c_width_64``
     - an ingress beat is taken at beat width B (one point per width, 8 to
       64 bits in steps of 8)
     - ``cj_link``, ``fi_valid``
     - ``wide_sweep1`` (8, 24, 40, 56), ``wide_sweep2`` (16, 32, 48, 64)
   * - ``c_method1``
     - an AxC packet of a method 1 container ends at the gather
     - ``cj_axc_gather``
     - ``loopback``
   * - ``c_method1_stuffing``
     - as ``c_method1``, with trailing stuffing bits programmed
     - ``cj_axc_gather``
     - ``cfg_change_stuff``
   * - ``c_method3``
     - an AxC packet of a method 3 container ends at the gather
     - ``cj_axc_gather``
     - ``cfg_change_stuff``
   * - ``c_tx_seq_t0``
     - a packet is sent with a sequence number (T 0)
     - ``cj_pkt_cls``
     - ``loopback``
   * - ``c_tx_ts_t1``
     - a packet is sent with a timestamp (T 1)
     - ``cj_pkt_cls``
     - ``loopback_ts``
   * - ``c_tx_axc``, ``c_tx_vsd``, ``c_tx_ctrl_axc``, ``c_tx_scm``,
       ``c_tx_fcm``
     - a packet of the flow class is sent
     - ``cj_pkt_cls``
     - ``vsd_ctrl`` (VSD, Ctrl_AxC), ``scm_split3``, ``fcm_roundtrip``
   * - ``c_rx_axc``, ``c_rx_vsd``, ``c_rx_ctrl_axc``, ``c_rx_scm``,
       ``c_rx_fcm``
     - a received packet of the flow class reaches its unit
     - ``cj_link``, parser outputs
     - as for the sent classes
   * - ``c_tx_scm_odd_end``, ``c_rx_scm_odd_end``
     - a slow C&M frame ends off a byte boundary
     - ``cj_pkt_cls``, ``cj_hdlc_egr``
     - ``scm_split3``
   * - ``c_tx_scm_abort``, ``c_rx_scm_abort``
     - a slow C&M frame is sent or received as aborted
     - ``cj_pkt_cls``, ``cj_hdlc_egr``
     - ``regs_cnt_link``
   * - ``c_zero_fill_axc``
     - the playout buffer answers an AxC read with no data, so the scatter
       plays zeros
     - ``cj_link``, ``pob_ax_hit``
     - ``window_late``
   * - ``c_zero_fill_ctrl``
     - the same for a control flow read
     - ``cj_link``, ``pob_cr_hit``
     - ``vsd_big``

Counter events
~~~~~~~~~~~~~~

One cover point is placed on each counter input of the register unit. A link
or port event is sampled at the input of ``cj_reg_cnt``, the same cycle it is
counted, summed over links and ports. A flow event is sampled in
``cj_reg_fcnt`` when the counter takes it from the packetizer, the parser or
the playout buffer. The byte counters (RX_BYTES, TX_BYTES) move with the
frame counters and have no point of their own.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Expected test
   * - ``c_lev_trk_resync``
     - TRK_RESYNC
     - ``resync``
   * - ``c_lev_trk_hfn_err``, ``c_lev_trk_bfn_err``
     - TRK_HFN_ERR, TRK_BFN_ERR
     - ``regs_cnt_link``
   * - ``c_lev_trk_hf``, ``c_lev_bld_hf``
     - TRK_HF, BLD_HF
     - ``loopback``
   * - ``c_lev_hdi_frames``, ``c_lev_hdo_frames``
     - HDI_FRAMES, HDO_FRAMES
     - ``scm_split3``
   * - ``c_lev_hdi_crc``, ``c_lev_hdi_abort``, ``c_lev_hdi_long``
     - HDI_CRC, HDI_ABORT, HDI_LONG
     - ``regs_cnt_link``
   * - ``c_lev_hdo_reasm``
     - HDO_REASM
     - ``scm_split3_loss``
   * - ``c_lev_hdo_dup``
     - HDO_DUP
     - ``scm_split3_dup``
   * - ``c_lev_fci_frames``, ``c_lev_fco_frames``
     - FCI_FRAMES, FCO_FRAMES
     - ``fcm_roundtrip``
   * - ``c_lev_fci_error``
     - FCI_ERROR
     - ``regs_cnt_link``
   * - ``c_lev_fci_police``, ``c_lev_fco_police``
     - FCI_POLICE, FCO_POLICE
     - ``fcm_police``
   * - ``c_lev_fco_crc``
     - FCO_CRC
     - none, see below
   * - ``c_lev_fco_overflow``
     - FCO_OVERFLOW
     - ``regs_fco_overflow``
   * - ``c_lev_pkt_nopage``
     - PKT_NOPAGE
     - ``regs_pkt_nopage``
   * - ``c_lev_pkt_cap``
     - PKT_CAP
     - ``regs_pkt_cap``
   * - ``c_lev_pkt_shed``
     - PKT_SHED
     - ``regs_shed``, ``port_fail_load_shed``
   * - ``c_lev_bld_underrun``
     - BLD_UNDERRUN
     - ``resync``
   * - ``c_lev_cmt_refused``
     - CMT_REFUSED
     - ``cmt_refuse``
   * - ``c_pev_rx_frames``, ``c_pev_tx_frames``
     - RX_FRAMES, TX_FRAMES
     - ``loopback``
   * - ``c_pev_rx_crc``, ``c_pev_rx_mac_err``, ``c_pev_rx_unknown``,
       ``c_pev_rx_bad_hdr``
     - RX_CRC, RX_MAC_ERR, RX_UNKNOWN, RX_BAD_HDR
     - ``eth_err``, ``regs_cnt_link``
   * - ``c_pev_rx_overflow``
     - RX_OVERFLOW
     - ``regs_rx_overflow``
   * - ``c_pev_tx_abort``
     - TX_ABORT
     - ``port_fail_stall``
   * - ``c_pev_failover``
     - FAILOVER
     - ``port_fail_link``
   * - ``c_pev_tx_held``
     - TX_HELD
     - ``regs_tx_held``
   * - ``c_fev_tx_pkts``, ``c_fev_rx_pkts``
     - TX_PKTS, RX_PKTS
     - ``loopback``
   * - ``c_fev_tx_drop``
     - TX_DROP
     - ``regs_pkt_cap``
   * - ``c_fev_seq_gap``, ``c_fev_ooo``
     - SEQ_GAP, OOO
     - ``scm_split3_loss``, ``scm_split3_reorder``
   * - ``c_fev_dup``
     - DUP
     - ``window_dup``
   * - ``c_fev_late``, ``c_fev_early``
     - LATE, EARLY
     - ``window_late``, ``window_early``
   * - ``c_fev_lost``
     - LOST
     - ``window_late``
   * - ``c_fev_align``
     - ALIGN
     - ``regs_cnt_flow``

FCO_CRC counts a fast C&M frame whose CRC-32 fails inside the block, which
the ports cannot produce (interface chapter, fast C&M toward the framer).
Its cover point is kept so that a change to that rule shows, and it is
waived in ``dv/coverage_waivers.txt`` with a line ``cover:c_lev_fco_crc``
and the reason. A waived point at zero does not fail the target.

Requirement cases in CI
-----------------------

CI runs every test of ``dv/tests.txt``. Each feature and corner case of the
requirements is reached by at least one of them, as listed below. A case
that appears only in ``make test-long`` is not counted here.

.. list-table::
   :header-rows: 1

   * - Requirement case
     - CI test
   * - Slow C&M carried as RoE control packets with flags and FCS stripped,
       the last partial byte shifted and padded, and both regenerated at the
       receiver
     - ``scm_split3``, ``unit_hdlc``
   * - VSD and Ctrl_AxC words in their own packets
     - ``vsd_ctrl``
   * - Fast C&M as an Ethernet frame with its FCS added and checked, and the
       policed rate in both directions
     - ``fcm_roundtrip``, ``fcm_police``
   * - Control payloads up to 1,500 bytes reassembled at the receiver
     - ``vsd_big``, ``scm_seg32``, ``scm_seg33``
   * - S bit at each new hyperframe, sync word and HFN resynthesized, BFN
       advanced every 150 hyperframes
     - ``loopback``, ``bfn_wrap``
   * - AxC containers packed under methods 1 and 3, stuffing sent as zero
     - ``cfg_change_stuff``, ``load_m1_blocks``, ``unit_axg``
   * - Word width from 8 to 64 bits
     - ``wide_sweep1``, ``wide_sweep2``
   * - 1 to 32 containers per link, I and Q widths, payload size, mapping
       method and playout delay drawn per link
     - ``load_rand_s1``, ``load_b40``, ``load_segments``, ``wide``
   * - Four links at 10 Gb/s with no drop and no underrun (throughput)
     - ``load_jitter``, ``load_full``
   * - Playout delay constant under 40 us of delay variation and reordering
     - ``load_jitter``, ``load_burst``, ``reorder_nbf1``
   * - Ingress-to-wire latency
     - ``load_full`` (a listed known issue)
   * - Backpressure, loss and duplication from the MAC model
     - ``load_jitter``, ``port_fail_load_bp``, ``window_dup``
   * - Sequence numbers with every loss and duplicate counted
     - ``scm_split3_loss``, ``scm_split3_dup``, ``window_late``,
       ``window_early``
   * - HDLC frame ending off a byte boundary split across three packets
     - ``scm_split3``, ``scm_split3_dup``, ``scm_split3_loss``,
       ``scm_split3_reorder``
   * - Hyperframe start inside a packet
     - ``hf_inside``
   * - BFN preloaded near its wrap
     - ``bfn_wrap``
   * - 31-bit sequence number wrap
     - ``seq_wrap``
   * - One link's container table changed while the other three run at
       full load
     - ``cfg_change_axc``
   * - A port failing mid-frame
     - ``port_fail_stall``, ``port_fail_load_mid``
   * - Each reset alone in mid-traffic, with an access in the first cycle
       after it
     - ``reset_core``, ``reset_apb``, ``reset_core_load``,
       ``reset_apb_load``, ``unit_apb``
   * - Shadowed configuration applied at a hyperframe boundary
     - ``regs_commit``, ``cmt_refuse``, ``load_refuse_s1``
   * - Statistics and interrupts
     - the ``regs_`` tests of ``dv/tests.txt``

Tests outside CI
----------------

``make test-long`` runs ``dv/tests_long.txt`` on the same bench before every
release. It holds the long loads, the extra seeds of ``load_rand`` and
``load_refuse``, and the sweeps that repeat a case CI already reaches. A test
is in exactly one of the two lists. These tests were moved out of CI to keep
it within its time budget:

.. list-table::
   :header-rows: 1

   * - Test
     - Why CI still reaches its case
   * - ``load_rand_s2``, ``load_rand_s3``
     - further seeds of ``load_rand``, whose draw ``load_rand_s1`` runs
   * - ``load_b40_draw``
     - a single earlier draw of ``load_rand`` around a link of five-byte
       beats at T 8, which ``load_b40`` runs alone and ``load_rand_s1``
       draws among random links
   * - ``load_full_cross``
     - the load of ``load_full``, which CI runs, with each link's packets
       sent to both ports, which ``load_cross`` reaches at a shorter load
   * - ``reorder_nbf2``
     - the reordering case of ``reorder_nbf1`` at N_bf 2
   * - ``port_fail_load_last``
     - a failure on a held last beat, which ``port_fail_last`` reaches on
       one link, under the load of ``port_fail_load_mid``
   * - ``load_gap_nbf23``
     - the port gap check of ``load_gap`` at another N_bf

Results
-------

``make coverage`` in CI measures the cover points together with line and
branch coverage over every test of ``dv/tests.txt``, run once on the
instrumented ``tb_top`` and unit benches of ``make test``. In its two-core
run on commit ``c2e8e9d`` every unit was above 90 % in lines and branches
(the lowest were ``reg`` at 98.4 % of lines and ``hdlc`` at 96.5 % of
branches, README, Coverage). 83 of the 86 cover points were hit and
``c_lev_fco_crc`` is waived. ``c_tx_scm_abort`` and ``c_rx_scm_abort``
stayed at zero although ``regs_cnt_link`` passed, so the target is not met
until a test of ``dv/tests.txt`` sends and receives an aborted slow C&M
frame.

Cover points are counted for the unit whose module the checker is bound
into. The counter events are sampled in ``cj_reg_cnt`` and ``cj_reg_fcnt``,
so they belong to ``reg``.
