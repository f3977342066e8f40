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

Latency
-------

Every load test of ``tb_top_load`` that carries traffic measures the latency
of every AxC packet. It is counted from the ingress beat that carries the
last bit of the container in the packet's last basic frame to the packet's
first beat taken at the port (``tx_tvalid`` and ``tx_tready``). The monitor
sits at the near port, ahead of the network model, so delay variation,
holds, loss and reordering do not reach it and every load test can measure
it. A packet above its bound fails the test.

The bound follows the guard band of the interface chapter. A packet waits
for the close-to-port depth D (48 cycles), for at most one non-AxC frame
that the guard let start (the slack S, plus one beat interval of the framer
for the close estimate), and for the AxC packets of its port that closed
before it (W). The testbench computes W from the close time of every
container, that is the beat that carries its last byte, and serves the
packets of a port in close order over two periods with aligned framers.

- When GUARD is set by the software rule and is at least D, or is given on
  the command line, the bound is 200 cycles.
- When the rule gives a GUARD below D, the interface chapter gives no
  200-cycle figure. The bound is then ``D + S + beat + W``, or 200 when that
  is lower.
- With framers that are not aligned (``load_b40_draw``) a packet can also
  wait behind the runs of the other links. W then adds one period of the AxC
  packets of every link on the port, and the port time of the longest
  non-AxC frame stands in for S, because a frame forced out by its maximum
  wait can take the port. That bound lies above 200 cycles, so this draw
  checks the bound of the rule and not the target.

``load_rand`` draws its placement by the rule with aligned framers. The
links of a port share one N_bf, link j of m on a port starts j/m of a packet
period later, each close of a port follows the one before it by at least
that packet's port time and two beats, and GUARD comes from the close times.
Every seed checks every AxC packet against 200 cycles.

The software rule takes the longest wait from the phases alone, as the
register chapter example does, and every container of a phase is counted as
closing at the start of it. The staggered placement (``+PLACE=stagger``)
puts container ``13*i mod 32`` on phase ``floor(13*i/32)`` at N_bf 28, so
the containers of one phase are 122 bytes apart in the basic frame and
successive closes of a port are about one packet's port time (57.4 cycles)
apart. Its GUARD is taken from the close times instead (W 2.6 cycles and one
beat, GUARD 193). ``load_full_long`` uses this placement, which the port gap
check accepts with 1,529-byte VSD and 1,518-byte fast C&M frames (free time
366.27 cycles against two gaps of 140.7), while the placement of the
register chapter example is refused at any GUARD the rule allows.

``load_example_n10`` runs the placement example of the interface chapter:
two links on port 0, each with two 1,200-bit containers at N_bf 10, on
phases 0 and 2 and on phases 4 and 6, 1,529-byte VSD segments, two
1,514-byte fast C&M frames per link and GUARD 200. Counted from the close
times, a container 0 packet of link 1 closes 232.1 cycles after the
container 1 packet of link 0, which takes 285.7 cycles of port time, so W is
53.6 cycles and the GUARD rule gives 142. Two variants follow the rule:

- ``load_example_n10_rule`` sets GUARD 142 with the same frames. S is then
  94, the VSD segment needs two gaps of 191.7 cycles in 327.0 free, and link
  1 is refused with PORT_GAP.
- ``load_example_n10_short`` sets GUARD 142 with 1,229-byte VSD segments and
  1,218-byte fast C&M frames, which the check accepts, and checks 200
  cycles.

These tests carry traffic and measure no latency:

- the port failure, reset and slow C&M hold tests of the other groups,
  because after a failover a port carries links that the port gap check
  does not cover;
- ``load_refuse`` and ``load_gap``, which only commit;
- ``load_full_nbf48``, whose commit is refused with PORT_GAP as the model
  predicts.

The figures below come from the last ``make test`` of this tree.

.. list-table::
   :header-rows: 1

   * - Test
     - GUARD
     - W, cycles
     - Bound, cycles
     - Worst, cycles
     - Result
   * - ``load_full``, ``load_full_cross``
     - 85
     - 154.4
     - 200
     - 219
     - 13 and 11 of 2,277 packets above the bound on ports 0 and 1
       (``load_full``)
   * - ``load_example_n10_short``
     - 142
     - 53.6
     - 200
     - 309
     - 31 of 406 above
   * - ``load_full_stagger``
     - 193
     - 2.6
     - 200
     - 185
     - passed
   * - ``load_full_long``
     - 193
     - 2.6
     - 200
     - 187 and 177
     - passed
   * - ``load_example_n10``
     - 200
     - 53.6
     - 200
     - 389
     - 41 of 406 above
   * - ``load_jitter``
     - 31
     - 118.7
     - 200
     - 163
     - passed
   * - ``load_burst``
     - 31
     - 118.7
     - 200
     - 163
     - passed
   * - ``load_cross``
     - 103
     - 66.5
     - 200
     - 110
     - passed
   * - ``load_segments``
     - 200
     - 0
     - 200
     - 47
     - passed
   * - ``load_m1_blocks``
     - 135
     - 44.8
     - 200
     - 98
     - passed
   * - ``load_b40``
     - 0
     - 148.5
     - 244
     - 177
     - passed
   * - ``load_rand_s1``
     - 171
     - by the draw
     - 200
     - 82 and 109
     - passed

Where two figures are given, they are those of port 0 and port 1. The tests
of ``dv/tests_long.txt`` carry the same check.

Benches and builds
------------------

Every top-level test runs on ``tb_top``, whose test tasks are compiled out
of line (``/*verilator no_inline_task*/``), so the design and its checkers are
compiled once. ``make test`` builds every bench with line and user coverage
and keeps one data file per test for ``make coverage``. ``dv/run_tests.py``
builds ``tb_top`` with every core while the unit benches build beside it,
half as many at once as ``--jobs``, and a free runner takes the longest test
of the benches built so far, by the times of ``dv/test_seconds.txt``.
With the tasks out of line, a nonblocking assignment made in a fork branch
that ends before ``disable fork`` can be lost, so a test makes such an
assignment again after ``disable fork``.

Benches are built through ``ccache`` when it is installed, with the cache in
``BUILD/ccache`` (``CJ_CCACHE_DIR``). Sources are given by paths relative to
the project root, so a copy of the tree generates the same C++. A
mutant copy is built like ``make test``. Because every generated file is its
own object and the DFG pass is off, a mutant that changes an expression
changes a few files and not the model header, and the cache serves every
other object.

The MAC model runs both directions at the 25 Gb/s line rate. Its transmit
side keeps a credit in bits, gains 25e9/575e6 bits per core cycle and holds
``tx_tready`` low while the credit is short, charging every frame 20 bytes
of preamble and gap. Its receive side starts a looped frame only when the
previous frame and its gap would have left a 25 Gb/s line, and then sends
the frame at one beat per cycle. Backpressure, delay variation, reordering,
loss, duplication and port failures act on top of the pacing. The pacing
queues the frames that a delay draw bunches, so ``load_jitter`` draws up to
21000 cycles and fails if a frame waits more than 2000 cycles for the receive
line, which keeps the delay variation at the port within 40 us. A test can ask
for a port at the beat rate (36.8 Gb/s) with ``+MAC_BEAT_RATE``, which only
``regs_rx_overflow`` does, because its bounds need both ports delivering back
to back.

The APB model can space its accesses. ``+APB_GAP=n`` adds n idle pclk
cycles after every access, which moves the configuration and the commits
against the traffic and the random draws of the MAC model. ``scm_fast_gap1`` and ``load_jitter_gap1`` run their tests
with one idle cycle after every access.

``make coverage`` builds its own copy of every bench in ``BUILD/coverage``
with ``--coverage-line --coverage-user``. Only the design and the cover point
checkers (``dv/sva/cj_cover_*.sv``) are instrumented, as ``dv/coverage.vlt``
sets. The data files are merged into ``BUILD/coverage/summary.txt``, which
gives lines and branches per file and per unit, then every cover point with
its count and the number of tests that hit it (``cover_tests.txt`` names
them). Branches are the ``if``, ``else``, ``case`` and conditional-operator
points that Verilator writes, merged per line and kind. The target fails
when:

- a unit is below 90 % and is not listed as a known shortfall;
- a unit has no figure, because an ``rtl/`` file of it has no data or it has
  no line or branch points;
- a cover point is never hit, or a cover point named in this plan has no
  data;
- a test of the list timed out, crashed or left no data file.

A unit below target is listed in ``dv/known_issues.txt`` with a line of the
form ``coverage:pob lines 89.2% branches 83.3% reason``, and passes while it
holds both figures. The unit names are those of the summary (``trk``,
``cwd``, ``hdlc``, ``fcm``, ``axc``, ``pkt``, ``sch``, ``prs``, ``pob``,
``bld``, ``reg``, ``top``, ``shared``). A file used by several units counts
as ``shared``.

A test that fails can stay in the suite as a line of the same file, which
gives the test, the error kinds it may report and the reason. ``tb_top``
prints every error with its kind (``ERROR [latency] @cycle: ...``) and ends
the log with the count of each kind, so errors past the print limit are
counted too. The kinds are:

- ``latency``, an AxC packet later than its latency bound;
- ``port_gap``, a commit refused with PORT_GAP as the model predicts;
- ``both_ports``, a load sent to both ports in which a link never arrives on
  both at once;
- ``check``, every other check.

``dv/run_tests.py`` counts the failure of a listed test as expected only
when the simulator ended normally, the post-check (if any) passed, at least
one error was reported and every error is of a listed kind. A crash, a
time-out, the cycle watchdog, a failed assertion or ``$fatal`` fails CI as in
an unlisted test. A listed test that passes is reported with a note and does
not fail CI.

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
     - ``load_full_stagger``, ``load_full_long``, and ``load_full`` (a listed
       known issue)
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

Feature tests
-------------

Every unit is in place and every link instance carries both directions. The
table lists the tests that check each feature, beyond the requirement cases
above. The feature text says where a test belongs to ``make test-long``.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - AxC round trip, one and two containers, T=0 and T=1, bit-exact egress
       at a constant delay, pcap and FCS check
     - ``loopback``, ``loopback_ts``, ``hf_inside``, ``seq_wrap``,
       ``bfn_wrap``
   * - Slow C&M frame ending off a byte boundary over three packets, with a
       repeated, lost or reordered middle segment; frames of exactly 32 and
       33 segments
     - ``scm_split3``, ``scm_split3_dup``, ``scm_split3_loss``,
       ``scm_split3_reorder``, ``scm_seg32``, ``scm_seg33``
   * - Fast C&M round trip with CRC-32 appended, checked and stripped, and
       policing both ways
     - ``fcm_roundtrip``, ``fcm_police``
   * - Fast C&M ingress policer: a frame longer than the burst dropped whole
       without taking tokens, and a burst lowered by a commit while frames
       flow
     - ``dr46_fcm_over_burst``, ``dr47_policer_burst_change``
   * - Guard band: a held frame's maximum wait taken from the ingress bank
       between h and the bank flip, and TX_HELD for frames held by the close
       estimate alone with no AxC descriptor queued
     - ``dr48_wait_bank``, ``dr57_one_condition``
   * - A commit accepted after packets of h arrived in the new container
       length, against the software rule
     - ``dr49_late_commit``
   * - Drain of a link shed with the TX buffer pool empty and frames queued
     - ``dr56_shed_drain``
   * - A burst of short slow C&M frames from the far end into one control
       word per hyperframe while four links run the full load
     - ``scm_hold_load``
   * - Fast C&M egress policer: a frame judged in the cycle a lowered burst
       takes effect
     - ``unit_fcm_egr_burst``
   * - Port gap check at the GUARD boundary with padded packets and a
       1529-byte frame, VSD packets of V bytes under a larger map
     - ``dr41_port_time``, ``dr43_vsd_surplus``
   * - VSD and Ctrl_AxC round trip with the hyperframe lag, and over 1500
       bytes per hyperframe
     - ``vsd_ctrl``, ``vsd_big``
   * - All four links at word widths from 8 to 64 bits
     - ``wide``, ``wide_sweep1``, ``wide_sweep2``
   * - 40 us of reordering at N_bf 1 (N_bf 2 in ``make test-long``), late and
       early packets at the window edges
     - ``reorder_nbf1``, ``window_late``, ``window_early``
   * - Port failure by ``link_up``, by a ``tready`` stall and on a held last
       beat, a failure inside a fast C&M frame on one link and under load
     - ``port_fail_link``, ``port_fail_stall``, ``port_fail_last``,
       ``port_fail_load_fcm``, ``port_fail_fcm``
   * - Port failure under load on four links at the first beat, mid-frame,
       with backpressure on the backup port and with a shed link (on a held
       last beat in ``make test-long``)
     - ``port_fail_load_first``, ``port_fail_load_mid``,
       ``port_fail_load_bp``, ``port_fail_load_shed``
   * - Container table, control map and method 1 and 3 stuffing changed by a
       commit while the other links run
     - ``cfg_change_axc``, ``cfg_change_map``, ``cfg_change_stuff``
   * - AxC packets open at three live commits of one link with two
       containers, at N_bf 3 to 7 and set phases: two commits that change
       only the slow C&M bit order and one between them that changes N_bf,
       the phases and a container's width. Every packet on the wire is
       whole, the packets open at the first and third commit are kept and
       sent whole, the one open at the second is discarded with its
       sequence number used, its basic frames are played as zeros and
       counted lost, and the far-end gaps, TX_PKTS, TX_DROP and TX_FRAMES
       match the model
     - ``bank_open_n3_n6``, ``bank_open_n5_n7``, ``bank_open_n7_n4``
   * - Live commits that flip the slow C&M bit order and move container 1
       between two phases, with BUSY rising just before an ingress
       hyperframe start. APB runs at the core clock and the COMMIT write
       moves by one core cycle per commit, so the write completes 2 cycles
       before to 18 cycles after the framer beat that starts the hyperframe,
       with h two hyperframes later. N_bf 3 leaves a packet open at every
       hyperframe start, container 0 keeps it and container 1 discards it,
       and every packet, the egress and the counters match the model, which
       takes the old bank before h and the new one from h
     - ``commit_edge``
   * - A live commit at h = ING_HF + 3 that changes only container 1's
       phase (and on even seeds its N_c, smaller), at T/8 8 to 20 and N_bf
       3 to 7 with two containers of up to 200 bits on their own rings:
       container 0 sends its open packet whole and loses no basic frame,
       sequence number or bit, and container 1 loses exactly its open
       packet and the basic frames of h before its first new boundary,
       counted from the kept origin. Also a kept method 1 container of k 9
       whose block stuffing goes on across h, and a commit from N_bf 5 to 7
       that moves the origin and discards both open packets
     - ``keep_phase_s1`` to ``keep_phase_s4``, ``keep_m1_k9``,
       ``keep_nbf_change``
   * - A live commit whose h is the second or third hyperframe of a VSD
       packet of K_hf 2 or 3, and on seeds 2 and 3 of a Ctrl_AxC packet as
       well, at T/8 12 to 20, N_bf 8, L equal to K_hf and V 64 to
       1500/K_hf, with one container whose phase is the only change. Every
       VSD and Ctrl_AxC byte of the packet over h and of the packets before
       and after it plays as sent, compared byte by byte with the source,
       and the control flows count no LOST across the commit. In the cut
       tests the commit also adds one to three slots to the VSD ring, so the
       packet over h plays its hyperframes from h on as zeros and counts
       each one lost, while Ctrl_AxC (seed 2, K_hf 1) loses nothing
     - ``ctl_keep_s1`` to ``ctl_keep_s4``, ``ctl_cut_s1``, ``ctl_cut_s2``
   * - A live commit for the hyperframe after an HFN wrap, with the framer's
       beats on three cycles in a row: the start of the wrap hyperframe, a
       beat that breaks the sequence and the start of h where the tracker
       takes data again. T/8 8 to 20, N_bf 3 to 6 raised by 1 to 4, two
       containers. ING_BANK is the new bank at h, every packet of h is in
       the new N_bf and phases, and the egress matches the model. Also the
       same with a BFN taken back from the received bytes in place of the
       wrap, and a lock without a BFN change
     - ``lock_bank_wrap_s1`` to ``lock_bank_wrap_s4``,
       ``lock_bank_bfn_fix_s1``, ``lock_bank_plain_s1``
   * - Tracker lock two cycles after a hyperframe start that steps the
       counted BFN, at T=8 with one-byte beats in every cycle. The step is
       the HFN wrap from 149 to 0, or the correct BFN taken back after a
       flipped BFN byte two hyperframes earlier. The framer breaks the
       sequence on the next beat and restarts at X 0 of h on the beat after,
       and a live commit for h moves the container and halves N_bf. The
       tests read the label and ToD capture cycle of the lock, ING_BANK in
       h, the tracker counters and the flow and port counters, and check
       every packet and the egress against the model, old bank before h and
       new bank from h, also for the two tests that restart one beat later
     - ``dr95_lock_hfn_wrap``, ``dr95_lock_bfn_fix``,
       ``dr95_lock_hfn_wrap_late``, ``dr95_lock_bfn_fix_late``
   * - Core reset asserted 1 to 60 core cycles after the SETUP edge of a
       read of ID, a read of SCRATCH and a write of SCRATCH, with each access
       answered by its own data or by PSLVERR and zero, reads with the SETUP
       phase on the first four pclk edges after ``rst_n`` asserts with their
       wait states, and accesses in the first cycles after a core reset,
       after an APB reset and after both
     - ``apb_cut_read_id``, ``apb_cut_read_scratch``, ``apb_cut_write``,
       ``apb_reset_edges``
   * - Method 1 blocks of 2^9, 2^12 and 2^15 basic frames with N_st inside
       one basic frame and over several, with and without a phase, over 20
       hyperframes (nine block ends at k 9, one at k 12), payload and egress
       bit-exact; block ends at k 13 and k 15 after 32 and 128 hyperframes,
       the first block across the BFN step, in ``make test-long``
     - ``load_m1_blocks``, ``load_m1_k13``, ``load_m1_k15``
   * - Ethernet errors at the parsers (FCS, ``tuser``, unknown EtherType, DA,
       flow_id, version, pkt_type), each dropped and counted with the next
       frame unharmed
     - ``eth_err``
   * - Malformed frames at the parsers (runt, ``tkeep`` faults, an AxC
       payload 8 bytes short with a good FCS), each dropped and counted with
       the next frame unharmed
     - ``eth_err_malformed``
   * - VSD and Ctrl_AxC packets of 16 bytes against V 64, each behind two
       late full-length packets of another pattern, counted as bad headers
       with their hyperframe played as zeros and counted lost, and a
       hand-made packet of the right length played as sent
     - ``rx_vsd_short``
   * - A VSD packet (V 77 to 555, K_hf 1) or a Ctrl_AxC packet replaced on
       the way by its header and 16 payload bytes padded to 60 bytes with the
       pad field set, or by a copy 16 bytes too long: RX_BAD_HDR 1, SEQ_GAP
       1, its hyperframe played as zeros and counted lost, every other
       hyperframe bit-exact
     - ``rx_vsd_length_s1``, ``_s3``, ``_s5``, ``_s8``,
       ``rx_ctrl_length_s4``, ``rx_vsd_long_s6``
   * - Each reset alone under traffic on four links
     - ``reset_core``, ``reset_apb``, ``reset_core_load``, ``reset_apb_load``
   * - Core reset from random power-up contents (``+verilator+rand+reset+2``):
       registers, both banks of every table and the counters read zero, and a
       table word left at its reset value acts as a written zero (subchannel
       map entries, a ring base of zero, an unwritten RXMAP, which makes every
       received frame a bad header, and unwritten method 3 masks). Each test
       first fills the pending bank of link 0 with words that would show (MAP
       entries of HFN, valid RXMAP entries, the ring base of flow 0 on the
       ring of container 28, MASK words of ones) and pulses the core reset,
       so a table copy that the reset misses fails the test at any seed
     - ``power_tables_s1``, ``power_map_t12_s1``, ``power_map_t20_s1``,
       ``power_map_scm_s1``, ``power_ring_s1``, ``power_rxmap_s1``,
       ``power_mask_s1``
   * - Scheduler copy of FLOW word 2 after a core reset: every control flow
       written with the largest rate and depth in both banks before the
       reset, then a port drained slower than its AxC link fills it. A fast
       C&M frame of a flow whose word is left at reset holds no tokens and
       waits until the AxC backlog drains, while one of a flow with a written
       word goes ahead at its maximum wait (TX_HELD 1)
     - ``clear_sch_rate``
   * - Statistics and interrupts through APB: flow, link and port counters
       driven by their events, commit at the activation label with its
       refusal reasons and with a control lag across the BFN wrap, table
       readback, TX shedding, guard band holds after a failover (TX_HELD), TX
       buffer drops by page cap and by an exhausted pool, fast C&M FIFO
       overflow toward the framer, builder underrun while the playout buffer
       clears. FCO_CRC has no test because the ports cannot produce it
     - ``regs_cnt_flow``, ``regs_cnt_link``, ``regs_shed``, ``regs_tx_held``,
       ``regs_pkt_cap``, ``regs_pkt_nopage``, ``regs_fco_overflow``,
       ``regs_bld_underrun``, ``regs_commit``, ``regs_commit_wrap``,
       ``regs_commit_lag``, ``regs_tables``, ``cmt_refuse``,
       ``tbl_readback``, ``apb_b2b``
   * - Receive buffer overflow with both ports sending one link's packets
       back to back, counted within the model's bounds
     - ``regs_rx_overflow``
   * - Interrupts: each cause raised, masked and cleared, ``irq`` within the
       bounds of the register chapter, an event in the cycle of its W1C clear
       kept, counter reads meeting increments
     - ``regs_irq``, ``regs_commit_wrap``
   * - Random per-link configurations on four links and both ports (word
       width, rate up to the whole IQ area, 1 to 32 containers in any slot
       with up to 16 samples, method 1 blocks up to 2^15 and fractional
       containers, method 3, N_bf, phases, T=0 and T=1, control map, delay,
       one to four links per port, fast C&M policer burst), no builder
       underrun, commit refusals predicted by the model in the documented
       order, port gap refusals and the lowest accepted GUARD, both ports
       delivering one link's packets, a link of five-byte beats at T=8 alone
       and among random links, VSD and Ctrl_AxC in segments. Seeds 2 to 65 of
       ``load_rand``, ``load_gap_nbf23`` and ``load_b40_draw`` are in
       ``make test-long``
     - ``load_rand_s1``, ``load_refuse_s1``, ``load_gap``, ``load_cross``,
       ``load_b40``, ``load_segments``
   * - Counters of tracker byte errors and of each kind of bad RoE header
     - ``regs_cnt_events``
   * - APB bridge at four clock ratios (pclk 100 MHz against clk 575 MHz
       and 137 MHz, pclk 541 MHz against clk 575 MHz, and pclk 575 MHz
       against clk 100 MHz, outside the supported range) with back-to-back
       transfers, wait states, and each reset and both together swept over
       every point of an access, in either order and 0 to 700 clk periods
       apart, for a read, a write and a write that runs like a COMMIT,
       against a model of the core side
     - ``unit_apb``, ``unit_apb_slow_core``, ``unit_apb_near_clk``,
       ``unit_apb_fast_pclk``
   * - APB bridge with one bit of each synchronized pair (acknowledge and
       ready, request and APB reset) captured one edge after the other, by a
       bench copy of ``cj_sync`` with an extra flop on the chosen bit, under
       every check of ``unit_apb``
     - ``unit_apb_ack_late``, ``unit_apb_ready_late``, ``unit_apb_req_late``,
       ``unit_apb_alive_late``
   * - APB bridge with the access engine of ``cj_reg``: a read of ID and a
       read of IRQ_ENABLE cut by a core reset before and after the answer, a
       read of ID with its SETUP phase on each of the first five pclk edges
       after ``rst_n`` asserts and its wait states, a COMMIT followed or cut
       by an APB reset running once at most, plain and with each
       synchronized bit one edge late
     - ``unit_apb_core``, ``unit_apb_core_ack_late``,
       ``unit_apb_core_ready_late``, ``unit_apb_core_req_late``,
       ``unit_apb_core_alive_late``
   * - APB bridge with the access engine of ``cj_reg`` and a core reset
       100 ps after the clk edge that raises ``eng_ack``, over 87 phases of
       ``clk`` against ``pclk``, with a mix of the old and the new answer
       forced into the answer registers: the runt seen on one pclk edge at
       some phases, and every read ending with PSLVERR and zero or its own
       data, never the mixed word
     - ``unit_apb_ack_runt``
   * - APB bridge with the access engine of ``cj_reg`` and an APB reset
       100 ps after the pclk edge that raises ``apb_req``, over 87 phases of
       ``clk`` against ``pclk``, with a mix of the old and the new payload
       forced into the payload registers: the runt seen on ``eng_req`` on one
       clk edge at some phases, and the cut write of SCRATCH running not at
       all or with its own word, never the mixed word
     - ``unit_apb_req_runt``
   * - Pipelined playout writer at line rate with the reader running,
       back-to-back duplicates, reset in mid-packet
     - ``unit_pob``, ``unit_pob_rate64``, ``unit_pob_rate256``,
       ``unit_pob_rate1500``, ``unit_pob_slots``, ``unit_pob_reset``
   * - Old-bank AxC packets that reach h while BUSY: written whole when the
       flow's enable, N_c and ring base agree in both banks, cut at h when
       one of them differs, with exact LOST counts over three commits, and
       the per-flow agreement bit after reset, random table writes to both
       banks and a reset in mid-run
     - ``unit_pob_commit``, ``unit_pob_same``
   * - Port gap check of the guard band against its own model
     - ``unit_sch_gap``
   * - Gather bit-exact at T=160/B=64 with 32 containers of 75 bits and
       N_bf=27, T=128/B=16, method 1 and 3 stuffing, method 1 blocks of 2^9
       to 2^15 basic frames over 4,200 basic frames (block ends at k 9, 10
       and 12, N_st up to 4,095)
     - ``unit_axg``
   * - Gather packets open at a bank change flushed as drops
     - ``unit_axg``
   * - Gather bank change at every hyperframe at T=8, N_bf 8 and 5, with
       8-byte beats on the basic frame edge and 7-byte beats that put the
       hyperframe start at each lane in turn, and a bank change where data
       resumes after a resynchronization at N_bf 28. Every packet, drop flag
       and bank against the model: the packet that closes at X=255 is sent
       whole under the old bank, the one open at each change is discarded,
       and the count goes on where data resumes with N_bf kept, or starts
       there when N_bf changes
     - ``unit_axg_bank``
   * - Gather at live commits that keep N_bf: only container 1's phase, or
       its phase and N_c, changed, with the kept containers' packets sent
       whole on the old grid and the changed ones discarded once and
       restarted at their new boundary; commits between N_bf 7 and 9 that
       set a new origin; method 1 blocks of k 9 kept and of k 10 recomputed;
       a bank change where data resumes with 12 containers kept; ingress off
       and on again; and the restart stall at T=160, B=64 with every frame's
       40 beats back to back when every container or 16 of them are kept
     - ``unit_axg_keep``
   * - Gather restarts with every basic frame's beats on consecutive cycles
       at T=160, B=64, N_bf 28 and 32 containers of 75 bits on 13 phases:
       resume after a resynchronization, a live commit that moves every
       phase by 14, a commit of N_bf and ingress off and on again. Each runs
       also with the restart frame at the end of its period and the next one
       at the start of its own, and the commits with the frame ahead late
       and the restart frame early. Every packet against the model, with
       the group queue peak, the hold of the cut and the overlap of the
       flush with the grid keeper printed for each restart
     - ``unit_axg_bunch``
   * - The same restarts while the packetizer takes a gather word in one
       cycle of two or of three
     - ``unit_axg_bunch_bp2``, ``unit_axg_bunch_bp3``
   * - The same restarts with a model of the packetizer's service (a data
       word costs one cycle, a drop word three, a closing word six at these
       sizes) and one or two 191-word fast C&M frames taking every other
       grant from the restart on, or from the basic frame before it; and all
       32 packets of the link closing in one basic frame, with and without
       such frames. The group queue peak is printed (75 and 46 of 128)
     - ``unit_axg_bunch_pkt``, ``unit_axg_bunch_pkt2``,
       ``unit_axg_bunch_pkt_ahead``, ``unit_axg_close_all``
   * - A resume after a resynchronization and a commit of every phase a
       hyperframe later, both restart frames late, at every T and B with at
       most 149 beats per basic frame
     - ``unit_axg_bunch_sweep_lo``, ``unit_axg_bunch_sweep_hi``
   * - Tracker bank decision at the beat where it takes data again after a
       resynchronization, with h at that hyperframe, before it (passed in
       the wait) and after it, the egress past ``h + L`` and behind it, at
       T=8 B=56 and T=64 B=64: the bank of every IQ beat against a commit
       model
     - ``unit_trk_bank``
   * - Table copies at zero after a core reset, from random power-up state:
       every stuffing mask word reads zero and masks never written add no
       stuffing, and playout ring bases and widths never written are zero
     - ``unit_axg_reset``, ``unit_pob_sparse``
   * - HDLC receive and transmit against a bit-serial model; slow C&M
       reassembly of whole runs from the first segment, reset in mid-frame, a
       third frame overtaking the first, idle jumps and restarts of the
       sequence number, a stopped line with 32 frames queued and the input
       never held, one segment 23000 cycles late at 0.17 and 0.09 bytes per
       cycle
     - ``unit_hdlc``
   * - Slow C&M discards counted once per lost frame: a stopped line with
       every later frame discarded, segments overtaking after a reset, a lost
       E next to a lost F, a frame with a discarded last segment dropped at
       once, frames racing a full line queue, and an egress stop with frames
       queued, on the line and in the window
     - ``hdlc_discard_stopped``, ``hdlc_reasm_once``, ``hdlc_discard_head``,
       ``hdlc_queue_race``, ``hdlc_egress_stop``
   * - Receive buffer drop rules (FCS, ``tuser``, ``tkeep`` faults, runts,
       oversize), each followed by a good frame
     - ``unit_rxq``
   * - Parser payload length check against ceil(N_bf x N_c / 8) on every
       link, bank and container, one check per cycle, and of VSD and
       Ctrl_AxC packets against K_hf, V and SEG (short, exact and long
       packets, segments, an index past V or not zero on an unsegmented
       flow, zero fields, checks during the sweep and after a second reset)
     - ``unit_prs_len``
   * - Classifier verdict for control packets of a wrong length, with the
       bank chosen around h while BUSY for both active banks
     - ``unit_prs_cls_len``
   * - Parser N_c copy from random power-up contents: checks during the
       clearing sweep and checks of a bank never written see N_c zero
     - ``unit_prs_len_power_up``
   * - CRC-32 of eight-byte words by constant XOR rows against the
       byte-serial ``cj_crc32_d64``, and good and corrupted frames judged by
       the residue of their last-word byte count
     - ``unit_crc32_rows``
   * - Packetizer frames, page accounting, caps, drops, shed, 31-bit sequence
       wrap, two capped flows written back to back while their pages return
       and a cap is rewritten
     - ``unit_pkt``
   * - Fast C&M ingress alone: CRC-32 and padding against the bench's own
       CRC, frame, error and policing events
     - ``unit_fcm_ing``
   * - Flow counter event intake: every source served in turn when it is the
       only one with events, merged playout counts added whole
     - ``unit_reg_fcnt_rr``
   * - Playout reader with every request of 32 flows lost while the counter
       unit takes one event in 9 cycles
     - ``unit_pob_events``
   * - Merged LOST counts at their worst case: one flow missing 41 times per
       basic frame of 80 cycles, the writer queue full of late packets, the
       counter unit taking one event in 11 cycles, every miss counted
     - ``unit_pob_lost_worst``
   * - Slow C&M reassembly at the third-frame limit of the window with P_cm
       1400
     - ``dr27_third_frame``
   * - Egress stopped and restarted by commits with Ctrl_AxC segments dropped
       across the restart, no stale control slot played
     - ``egress_restart``
   * - AxC packets of the links of a port served in close order: four links
       with ties and backpressure, a full order queue of 256 entries,
       failover mid-frame with three links queued, shed and restore, a core
       reset mid-frame, and the close-to-port time of a lone packet
     - ``unit_sch_order``, ``unit_sch_order_failover``,
       ``unit_sch_order_shed``, ``unit_sch_order_reset``,
       ``unit_sch_order_lone``
   * - Slow C&M input queues per link and port: fill to loss, the data area
       limit, one link's segments on both ports in one cycle, both ports at
       line rate, reset mid-traffic; cut and lost segments counted at
       reassembly; one link's segments on both ports and four links at P_cm
       64 forcing drops under full load, with RX_OVERFLOW 0
     - ``unit_prs_cmq``, ``hdlc_cut``, ``dr64_both_ports``,
       ``dr64_four_links``
   * - Packet grid and method 1 blocks kept across a resynchronization, at
       N_bf 28, 32 and across the position wrap, and one link resynchronized
       under full load with the placement rule, its packets on the grid of
       the activation hyperframe, egress bit-exact after the loss and every
       AxC packet of the four links within 200 cycles (worst 185)
     - ``unit_axg``, ``resync_grid_load``
   * - Grid restarts with every beat of a basic frame on consecutive cycles:
       one link of the staggered load (T/8 20, B/8 8, N_bf 28, 32 containers
       of 75 bits) resynchronized by a jump from X 10 to X 100, a live commit
       that moves every phase by 14, and a live commit from N_bf 28 to 24,
       each with every packet, sequence number and played sample checked;
       the resynchronization also with every other basic frame sent late in
       its period, so that two runs of beats meet, from the first start on
     - ``resync_bunch``, ``commit_bunch``, ``bunch_nbf_change``,
       ``resync_bunch_meet``
   * - Latency with the containers of a port staggered, with short and with
       1518-byte control frames, and the placement example of the interface
       chapter
     - ``load_full_stagger``, ``load_full_long``, ``load_example_n10``,
       ``load_example_n10_short``
   * - Link and port counters: byte counters past the 32-bit wrap, and the
       LINK_ERR, PORT_ERR and FAILOVER summaries, raised by error events and
       not by frame, byte, TX_HELD or CMT_REFUSED counts
     - ``unit_reg_cnt_wrap``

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
   * - ``load_full_nbf48_stagger``, ``load_full_cross_stagger``
     - the placement rule of ``load_full_stagger`` at N_bf 48 (GUARD 193,
       worst 183 cycles), and with every link on both ports (worst 185)
   * - ``load_example_n10_short``
     - the interface chapter's example at the GUARD of the rule with frames
       the port gap check accepts, a listed known issue whose guard fault
       ``load_example_n10`` also shows in CI
   * - ``load_example_n10_rule``
     - the refusal of the interface chapter's example at the GUARD of the
       rule, a commit that ``load_gap`` reaches at other sizes

Results
-------

``make coverage`` in CI measures the cover points together with line and
branch coverage over every test of ``dv/tests.txt``, run once on the
instrumented ``tb_top`` and unit benches of ``make test``. In the CI run of
this tree every unit is above 90 % in lines and branches, 85 of the 86 cover
points are hit and ``c_lev_fco_crc`` is waived. The tests of
``make test-long`` are not counted.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``trk``
     - 99.1 % (213/215)
     - 98.7 % (77/78)
   * - ``cwd``
     - 100.0 % (113/113)
     - 100.0 % (38/38)
   * - ``hdlc``
     - 99.8 % (830/832)
     - 96.6 % (311/322)
   * - ``fcm``
     - 100.0 % (246/246)
     - 99.2 % (125/126)
   * - ``axc``
     - 99.6 % (807/810)
     - 99.3 % (275/277)
   * - ``pkt``
     - 100.0 % (543/543)
     - 99.3 % (296/298)
   * - ``sch``
     - 98.6 % (1387/1406)
     - 98.7 % (467/473)
   * - ``prs``
     - 99.9 % (751/752)
     - 99.2 % (262/264)
   * - ``pob``
     - 98.5 % (871/884)
     - 97.9 % (323/330)
   * - ``bld``
     - 99.4 % (500/503)
     - 97.6 % (201/206)
   * - ``reg``
     - 98.4 % (725/737)
     - 96.7 % (262/271)
   * - ``top``
     - 100.0 % (10/10)
     - 100.0 % (4/4)
   * - ``shared``
     - 100.0 % (69/69)
     - 100.0 % (22/22)

``c_tx_scm_abort`` and ``c_rx_scm_abort`` need a slow C&M frame that is
aborted after its first segment has left. ``regs_cnt_link`` aborts a frame
after 100 bytes, past its first 64-byte segment, and sends a 150-byte frame
past a programmed maximum of 128 bytes. Both leave as a segment with ``E``
and ``abort``, and the far end drops both, so the test expects HDI_ABORT 2,
HDI_LONG 1 and HDO_REASM 2.

Cover points are counted for the unit whose module the checker is bound
into. The counter events are sampled in ``cj_reg_cnt`` and ``cj_reg_fcnt``,
so they belong to ``reg``.
