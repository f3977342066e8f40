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

Benches and builds
------------------

The top-level testbench ``dv/tb/tb_top.sv`` is built once per test group.
Verilator inlines every task call into the test sequence, so one bench of all
tests would compile into a single function of about 46 MB of C++. A group
bench is built with its ``CJ_TB_GROUP_`` define, dispatches only that
group's tests and keeps the module name ``tb_top``, the BFMs, the model, the
checkers and the watchdog.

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
- With framers that are not aligned (``load_rand``, ``load_b40_draw``) a
  packet can also wait behind the runs of the other links. W then adds one
  period of the AxC packets of every link on the port, and the port time of
  the longest non-AxC frame stands in for S, because a frame forced out by
  its maximum wait can take the port. These bounds lie far above 200 cycles,
  so the random seeds check the bound of the rule and not the target.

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
1,514-byte fast C&M frames per link and GUARD 200. The chapter accepts it
and states that no AxC packet waits for another, so the bound is 200 cycles.
Counted from the close times, a container 0 packet of link 1 closes 229.4
cycles after the container 1 packet of link 0, which takes 285.7 cycles of
port time, so W is 53.6 cycles.

These tests carry traffic and measure no latency:

- the port failure, reset and slow C&M hold tests of the other groups,
  because after a failover a port carries links that the port gap check
  does not cover;
- ``load_refuse`` and ``load_gap``, which only commit;
- ``load_full_nbf48``, whose commit is refused with PORT_GAP as the model
  predicts.

The figures below were measured on the RTL of this tree.

.. list-table::
   :header-rows: 1

   * - Bench
     - Tests of
   * - ``tb_top_basic``
     - ``cj_tests.svh``
   * - ``tb_top_load``
     - ``cj_tests_load.svh``
   * - ``tb_top_fault``
     - ``cj_tests_fault.svh``
   * - ``tb_top_regs``
     - ``cj_tests_regs.svh``
   * - ``tb_top_review``
     - ``cj_tests_review.svh``, ``cj_tests_restart.svh`` and ``cj_tests_mut.svh``

The review dispatcher hands a name it does not know to the restart
dispatcher, so both sets of tests start after the same counter sweep. A new
test is added to its group's dispatcher and names that group's bench. A test
that names ``tb_top`` fails as an unknown bench, and a group bench fails a
test name it does not know.

The model is built at ``-O1``. The file that holds the test sequence of a
group is built at ``-O0`` because it is one large function, and so is the
code that runs once (constructors, initial code and the registration of the
coverage points). Verilator joins no generated files into groups
(``--output-groups 0``) and runs without its DFG pass (``-fno-dfg``).
``CJ_VERILATOR_FLAGS="-CFLAGS -O0"`` builds everything at ``-O0``, which is
quicker to build and slower to run. ``dv/run_tests.py`` builds half as many
benches at once as ``--jobs``, with ``CJ_BUILD_JOBS`` compiler jobs each.
Benches build in the order of their tests' total time in
``dv/test_seconds.txt``, and a free runner takes the longest test of the
benches built so far. Those times only order the work, and a test missing
from the file counts as the mean of its bench.

Benches are built through ``ccache`` when it is installed, with the cache in
``BUILD/ccache`` (``CJ_CCACHE_DIR``). Sources are given by paths relative to
the project root, so a copy of the tree generates the same C++. The cache
does not carry one group bench over to another, because every generated
file includes the precompiled header with the group's testbench class. A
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
loss, duplication and port failures act on top of the pacing. A test can ask
for a port at the beat rate (36.8 Gb/s) with ``+MAC_BEAT_RATE``, which only
``regs_rx_overflow`` does, because its bounds need both ports delivering back
to back.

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
     - 11 of 2,277 packets above the bound on each port
   * - ``load_full_stagger``
     - 193
     - 2.6
     - 200
     - 297
     - 6 of 2,277 above on each port
   * - ``load_full_long``
     - 193
     - 2.6
     - 200
     - 291
     - 30 of 2,277 above on each port
   * - ``load_full_long_nbf32``
     - 195
     - 1.2
     - 200
     - 174
     - passed
   * - ``load_full_long_nbf32_g200``
     - 200
     - 1.2
     - 200
     - 174
     - passed
   * - ``load_example_n10``
     - 200
     - 53.6
     - 200
     - 621
     - 35 of 406 above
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
     - 200
     - 3,248.7 and 3,802.1
     - 3,581 and 4,123
     - 1,268 and 1,484
     - passed
   * - ``load_rand_s2``
     - 200
     - 1,385.1 and 386.3
     - 1,705 and 719
     - 641 and 301
     - passed
   * - ``load_rand_s3`` (every link on port 1)
     - 200
     - 9,006.5
     - 9,210
     - 3,096
     - passed
   * - ``load_b40_draw``
     - 200
     - 768.5 and 2,054.3
     - 1,101 and 2,387
     - 240 and 923
     - passed

Where two figures are given, they are those of port 0 and port 1. The other
tests of ``dv/tests_long.txt`` (seeds 4 to 65 of ``load_rand``,
``load_full_nbf48_g200``, ``load_m1_k13`` and ``load_m1_k15``) carry the
same check and were not run with it.

Results
-------

``make coverage`` measures the cover points together with line and branch
coverage. The first run over the whole suite was started on the RTL of
``cc37283`` and had not finished when these figures were taken. At that point
74 of the 130 tests of ``dv/tests.txt`` had left data: every unit-bench test,
every test of ``tb_top_load`` and ``tb_top_basic``, and five of
``tb_top_fault``. ``tb_top_regs``, ``tb_top_review``, ``tb_top_restart`` (whose two tests now run in ``tb_top_review``) and
the other tests of ``tb_top_fault`` had not run. Of the 74, the three load
tests of ``dv/known_issues.txt`` failed as listed there and the rest passed.
The figures below come from ``dv/run_tests.py --merge-only`` over those 74
data files. More tests can only add to a count, so every unit figure is a
lower bound of the whole-suite figure.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Cover points hit
   * - ``trk``
     - 195 of 199 (98.0 %)
     - 73 of 74 (98.6 %)
     - none in the unit
   * - ``cwd``
     - 110 of 113 (97.3 %)
     - 38 of 38 (100 %)
     - none in the unit
   * - ``hdlc``
     - 810 of 812 (99.8 %)
     - 300 of 312 (96.2 %)
     - 2 of 3
   * - ``fcm``
     - 242 of 242 (100 %)
     - 121 of 122 (99.2 %)
     - none in the unit
   * - ``axc``
     - 673 of 674 (99.9 %)
     - 243 of 248 (98.0 %)
     - 3 of 3
   * - ``pkt``
     - 517 of 522 (99.0 %)
     - 268 of 275 (97.5 %)
     - 11 of 12
   * - ``sch``
     - 1,249 of 1,266 (98.7 %)
     - 419 of 429 (97.7 %)
     - none in the unit
   * - ``prs``
     - 682 of 691 (98.7 %)
     - 225 of 230 (97.8 %)
     - none in the unit
   * - ``pob``
     - 865 of 886 (97.6 %)
     - 325 of 332 (97.9 %)
     - none in the unit
   * - ``bld``
     - 475 of 482 (98.5 %)
     - 193 of 204 (94.6 %)
     - none in the unit
   * - ``reg``
     - 718 of 737 (97.4 %)
     - 255 of 271 (94.1 %)
     - 20 of 44, ``c_lev_fco_crc`` waived
   * - ``top``
     - 10 of 10 (100 %)
     - 4 of 4 (100 %)
     - 24 of 24
   * - ``shared``
     - 69 of 69 (100 %)
     - 22 of 22 (100 %)
     - none in the unit

Cover points are counted for the unit whose module the checker is bound
into. The counter events are sampled in ``cj_reg_cnt`` and ``cj_reg_fcnt``,
so they belong to ``reg``. Every unit is above 90 % in lines and branches on
this subset. 60 of the 86 cover points were hit, ``c_lev_fco_crc`` is
waived, and 25 had a count of zero. Those 25 are the points whose expected
test had not run yet: the counter events of the error, policing, drop and
overflow tests (``regs_cnt_link``, ``fcm_police``, ``regs_pkt_cap``,
``regs_pkt_nopage``, ``regs_shed``, ``regs_rx_overflow``, ``regs_tx_held``,
``regs_fco_overflow``, ``regs_cnt_flow``, ``eth_err``, ``resync``,
``window_early``), and the aborted slow C&M frames of ``regs_cnt_link``. The
target is met only when the whole run reports every cover point hit.
