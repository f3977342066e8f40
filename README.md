# Cheongju-RoE 1.0

Cheongju-RoE is a four-link, structure-aware CPRI-over-Ethernet mapper and
demapper. Each link's basic-frame word stream is split into AxC, slow C&M,
VSD, Ctrl_AxC and fast C&M flows, carried as RoE packets over two 64-bit
AXI4-Stream Ethernet ports, and rebuilt at the far end with a fixed
programmed delay out of a 64 KB playout buffer per link. This is release 1.0
of the block.

```
        framer ingress x4                                framer egress x4
              |                                                  ^
 +------------v---------------------------+  +--------------------+-----------+
 | cj_trk -> cj_cwd -> cj_hdlc_ing         |  | cj_bld <- cj_axc_scatter       |
 |   |          \--> VSD, Ctrl_AxC bytes   |  |   ^   \<- cj_hdlc_egr          |
 |   v                   |                 |  |   |        cj_fcm_egr -> fco   |
 | cj_axc_gather -> cj_pkt <- cj_fcm_ing   |  | cj_pob (64 KB playout buffer)  |
 +-------------------|---------------------+  +---^----------------------------+
                     |          cj_link x4         |
              +------v------+               +------+------+
              |   cj_sch    |               |   cj_prs    |
              +--+-------+--+               +--+-------+--+
                 |       |                     ^       ^
              port 0   port 1               port 0   port 1
              AXIS TX                       AXIS RX

              cj_reg: APB, configuration banks and commit, counters, irq
```

## Layout

| Path | Content |
|---|---|
| `rtl/` | Verilog-2005 RTL, one module per file, file list `cj_roe_top.f` |
| `rtl/include/` | `cj_defs.vh` constants, register table `cj_regs.tsv` and the register map `cj_regmap.vh` generated from it |
| `dv/tb/` | top-level testbench, reference model, tests and the generated register constants `cj_tb_regs.svh` |
| `dv/unit/` | unit benches of the gather, HDLC engine, packetizer, fast C&M ingress and egress, receive buffer, slow C&M input queues, CRC rows, playout buffer, port gap check, scheduler order queue, APB bridge and link and port counters |
| `dv/sva/` | bound assertion checkers, one per unit |
| `dv/scripts/` | pcap check with a scapy RoE layer, register generator and the document checks of `make lint` |
| `dv/mutants/` | mutant table and its scripts |
| `doc/` | architecture, interface specification, registers, playout buffer, design review, test plan, formal and implementation notes |
| `sw/` | C register header `cj_roe_regs.h`, generated from the register table |
| `syn/`, `formal/`, `model/` | synthesis and layout setup, SymbiYosys proofs, Murphi models |

## Sizes and parameters

| Item | Value |
|---|---|
| CPRI links | 4, each with its own framer word stream in both directions |
| Word width | 8 to 64 bits per link, set at run time |
| Flows per link | 36: 32 AxC containers, VSD, Ctrl_AxC, slow C&M and fast C&M |
| Ethernet ports | 2, 64-bit AXI4-Stream, 25 Gb/s MAC outside the block |
| Playout buffer | 64 KB per link, 256 KB in all |
| TX packet buffer | 256 pages of 256 bytes per link |
| Core clock | `clk`, 575 MHz (1739 ps) |
| APB clock | `pclk`, 100 MHz (10000 ps), 18-bit byte address |

Every count that sets the size of a unit is a parameter whose default is the
full size. Reduced sizes are meant for synthesis and layout of a unit alone
(`doc/implementation.rst`, Size parameters).

| Unit | Parameter | Default |
|---|---|---|
| `cj_axc_gather`, `cj_axc_scatter` | `AXC_N` | 32 |
| `cj_pkt` | `PAGES` | 256 |
| `cj_pob` | `FLOW_AW`, `SLOT_AW`, `RING_AW` | 5, 10, 13 |
| `cj_prs_rxq` | `FIFO_AW`, `DESC_AW` | 9, 6 |
| `cj_hdlc_egr` | `RING_AW`, `SEG_AW` | 14, 5 |
| `cj_sch_queue` | `FLOWS` | 36 |
| `cj_bld` | `SLOT_W` | 2 |
| `cj_reg` | `LINKS` | 4 |

## Use

The test command is `make lint elab test coverage`. CI runs `.ci/run`, which
installs what it needs, runs `make lint elab` beside `make test`, then
`make coverage`, `make formal` and `make mutants`, and prints the wall and
processor time of each stage. Every stage fails CI when it fails.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the whole top level, warnings are errors, then `lint-docs`: the generated register files against their table, the table against `doc/registers.rst`, and the top-level ports against `doc/interface.rst` |
| `make regs` | writes `sw/cj_roe_regs.h`, `rtl/include/cj_regmap.vh` and `dv/tb/cj_tb_regs.svh` from `rtl/include/cj_regs.tsv` |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | builds the benches of `dv/benches.txt` with line and user coverage, runs the tests of `dv/tests.txt` and keeps one coverage data file per test |
| `make coverage` | merges the data files of the last `make test` and checks the coverage target (see Coverage) |
| `make test-long` | the longer loads, extra random seeds and sweeps of `dv/tests_long.txt`, run before a release (outside CI) |
| `make mutants` | applies each row of the mutant table to a copy of the RTL and runs the row's test |
| `make formal` | every proof runs at a reduced size, and some are bounded (`doc/formal.rst` gives the sizes and depths); the playout proof that a play is never stale does not close (abc pdr timed out at 170 s at the smallest size) and is checked only by its twin in the playout checker; the order queue of the scheduler has no proof, only its checker |
| `make model` | Murphi models of the playout buffer (outside CI, needs the Debian package `rumur`) |
| `make ram-macros` | elaborates the one-port RAM wrapper with macros and checks the macro counts (outside CI) |
| `make synth`, `make timing`, `make pnr` | synthesis, WC timing after buffering and layout on ASAP7, unit by unit (outside CI, needs `FLOW_HOME`) |
| `make -C syn layout-summary-<unit>` | reads a finished layout and fails on a missing figure, an unrouted net, a router DRC violation, negative setup or hold slack at WC or BC, or a port without both delays |
| `make -C syn synth-top-hier` | block netlist from the unit netlists under a synthesized top-level shell, timed at WC |
| `make -C syn netlist-sim` | Icarus run of the slow C&M transmitter bench on the RTL and on the `cj_hdlc_egr` netlist |

Tests run with `python3 dv/run_tests.py --build build --jobs N TEST ...`.
Every top-level test runs on one bench, `tb_top`, in which the design, the
bound checkers, the BFMs and the reference model are compiled once. Each
test task carries the Verilator metacomment `/*verilator no_inline_task*/`,
so it compiles into a C++ function of its own. A new test is a task with the
metacomment, a line in its file's dispatcher and a line in `dv/tests.txt` or
`dv/tests_long.txt`. The test plan (`doc/testplan.rst`) describes the build
options, the compiler cache and which requirement case each CI test reaches.

### CI time

CI should take about 30 minutes on an eight-core machine and must finish
well inside 120 minutes on a two-core one. `.ci/run` prints the wall and
processor time of each stage and its total. Both runs below started from a
clean clone with an empty HOME on the shared machine. The six-core run is
of this tree's RTL and tests except the arguments of `resync_grid_load`,
which runs with the placement rule since (the test itself passed on this
tree in 168 s). The two-core run, pinned with `taskset -c 0,1` so that
`nproc` gives 2, is of the tree before the fixes of `regs_cnt_link`,
`scm_hold_load` and the test runner's build jobs, so its `make coverage`
failed on the two slow C&M abort points and CI stopped there. `make formal`
and `make mutants` were then timed in the same clone on the same two cores.

| Stage | Six cores: wall | Six cores: processor | Two cores: wall | Two cores: processor |
|---|---|---|---|---|
| `make lint elab`, beside `make test` | 54 s | 49 s | 59 s | |
| `make test` | 947 s | 4,964 s | 2,808 s | 5,560 s |
| `make coverage` | 6 s | 6 s | 5 s | |
| `make formal` | 25 s | 67 s | 38 s | 69 s |
| `make mutants` | 285 s | 1,365 s | 1,377 s | 2,745 s |
| whole `.ci/run` | 21.1 min, passed | 107 min | 70.6 min with formal and mutants added | |

In the six-core run 132 tests passed and `load_full`, `load_example_n10`
and `resync_grid_load` failed as listed in `dv/known_issues.txt`, all seven
proofs passed, and of the 30 mutants 27 were killed, M24 survived as shown
equivalent and M18 and M20 are waived (`dv/mutants/`). The six cores are
those of the eight-core machine left free by the two-core run.

## Features

All eleven units are in place, and every link instance carries both
directions. The table lists what the tests check. A test that fails stays in
the suite and is named in `dv/known_issues.txt` with its reason.

| Feature | Test |
|---|---|
| AxC round trip, one and two containers, T=0 and T=1, bit-exact egress at a constant delay, pcap and FCS check | `loopback`, `loopback_ts`, `hf_inside`, `seq_wrap`, `bfn_wrap` |
| Slow C&M frame ending off a byte boundary over three packets, with a repeated, lost or reordered middle segment; frames of exactly 32 and 33 segments | `scm_split3`, `scm_split3_dup`, `scm_split3_loss`, `scm_split3_reorder`, `scm_seg32`, `scm_seg33` |
| Fast C&M round trip with CRC-32 appended, checked and stripped, and policing both ways | `fcm_roundtrip`, `fcm_police` |
| Fast C&M ingress policer: a frame longer than the burst dropped whole without taking tokens, and a burst lowered by a commit while frames flow | `dr46_fcm_over_burst`, `dr47_policer_burst_change` |
| Guard band: a held frame's maximum wait taken from the ingress bank between h and the bank flip, and TX_HELD for frames held by the close estimate alone with no AxC descriptor queued | `dr48_wait_bank`, `dr57_one_condition` |
| A commit accepted after packets of h arrived in the new container length, against the software rule | `dr49_late_commit` |
| Drain of a link shed with the TX buffer pool empty and frames queued | `dr56_shed_drain` |
| A burst of short slow C&M frames from the far end into one control word per hyperframe while four links run the full load | `scm_hold_load` |
| Fast C&M egress policer: a frame judged in the cycle a lowered burst takes effect | `unit_fcm_egr_burst` |
| Port gap check at the GUARD boundary with padded packets and a 1529-byte frame, VSD packets of V bytes under a larger map | `dr41_port_time`, `dr43_vsd_surplus` |
| VSD and Ctrl_AxC round trip with the hyperframe lag, and over 1500 bytes per hyperframe | `vsd_ctrl`, `vsd_big` |
| All four links at word widths from 8 to 64 bits | `wide`, `wide_sweep1`, `wide_sweep2` |
| 40 us of reordering at N_bf 1 (N_bf 2 in `make test-long`), late and early packets at the window edges | `reorder_nbf1`, `window_late`, `window_early` |
| Port failure by `link_up`, by a `tready` stall and on a held last beat, a failure inside a fast C&M frame on one link and under load | `port_fail_link`, `port_fail_stall`, `port_fail_last`, `port_fail_load_fcm`, `port_fail_fcm` |
| Port failure under load on four links at the first beat, mid-frame, with backpressure on the backup port and with a shed link (on a held last beat in `make test-long`) | `port_fail_load_first`, `port_fail_load_mid`, `port_fail_load_bp`, `port_fail_load_shed` |
| Container table, control map and method 1 and 3 stuffing changed by a commit while the other links run | `cfg_change_axc`, `cfg_change_map`, `cfg_change_stuff` |
| Method 1 blocks of 2^9, 2^12 and 2^15 basic frames with N_st inside one basic frame and over several, with and without a phase, over 20 hyperframes (nine block ends at k 9, one at k 12), payload and egress bit-exact; block ends at k 13 and k 15 after 32 and 128 hyperframes, the first block across the BFN step, in `make test-long` | `load_m1_blocks`, `load_m1_k13`, `load_m1_k15` |
| Ethernet errors at the parsers (FCS, `tuser`, unknown EtherType, DA, flow_id, version, pkt_type), each dropped and counted with the next frame unharmed | `eth_err` |
| Malformed frames at the parsers (runt, `tkeep` faults, an AxC payload 8 bytes short with a good FCS), each dropped and counted with the next frame unharmed | `eth_err_malformed` |
| Each reset alone under traffic on four links | `reset_core`, `reset_apb`, `reset_core_load`, `reset_apb_load` |
| Statistics and interrupts through APB: flow, link and port counters driven by their events, commit at the activation label with its refusal reasons and with a control lag across the BFN wrap, table readback, TX shedding, guard band holds after a failover (TX_HELD), TX buffer drops by page cap and by an exhausted pool, fast C&M FIFO overflow toward the framer, builder underrun while the playout buffer clears. FCO_CRC has no test because the ports cannot produce it | `regs_cnt_flow`, `regs_cnt_link`, `regs_shed`, `regs_tx_held`, `regs_pkt_cap`, `regs_pkt_nopage`, `regs_fco_overflow`, `regs_bld_underrun`, `regs_commit`, `regs_commit_wrap`, `regs_commit_lag`, `regs_tables`, `cmt_refuse`, `tbl_readback`, `apb_b2b` |
| Receive buffer overflow with both ports sending one link's packets back to back, counted within the model's bounds | `regs_rx_overflow` |
| Interrupts: each cause raised, masked and cleared, `irq` within the bounds of the register chapter, an event in the cycle of its W1C clear kept, counter reads meeting increments | `regs_irq`, `regs_commit_wrap` |
| Random per-link configurations on four links and both ports (word width, rate up to the whole IQ area, 1 to 32 containers in any slot with up to 16 samples, method 1 blocks up to 2^15 and fractional containers, method 3, N_bf, phases, T=0 and T=1, control map, delay, one to four links per port, fast C&M policer burst), no builder underrun, commit refusals predicted by the model in the documented order, port gap refusals and the lowest accepted GUARD, both ports delivering one link's packets, a link of five-byte beats at T=8 alone and among random links, VSD and Ctrl_AxC in segments. Seeds 2 to 65 of `load_rand`, `load_gap_nbf23` and `load_b40_draw` are in `make test-long` | `load_rand_s1`, `load_refuse_s1`, `load_gap`, `load_cross`, `load_b40`, `load_segments` |
| Counters of tracker byte errors and of each kind of bad RoE header | `regs_cnt_events` |
| APB bridge at three clock ratios with back-to-back transfers, wait states and resets of either domain in mid-transfer | `unit_apb`, `unit_apb_slow_core`, `unit_apb_fast_pclk` |
| Pipelined playout writer at line rate with the reader running, back-to-back duplicates, reset in mid-packet | `unit_pob`, `unit_pob_rate64`, `unit_pob_rate256`, `unit_pob_rate1500`, `unit_pob_slots`, `unit_pob_reset` |
| Port gap check of the guard band against its own model | `unit_sch_gap` |
| Gather bit-exact at T=160/B=64 with 32 containers of 75 bits and N_bf=27, T=128/B=16, method 1 and 3 stuffing, method 1 blocks of 2^9 to 2^15 basic frames over 4,200 basic frames (block ends at k 9, 10 and 12, N_st up to 4,095) | `unit_axg` |
| HDLC receive and transmit against a bit-serial model; slow C&M reassembly of whole runs from the first segment, reset in mid-frame, a third frame overtaking the first, idle jumps and restarts of the sequence number, a stopped line with 32 frames queued and the input never held, one segment 23000 cycles late at 0.17 and 0.09 bytes per cycle | `unit_hdlc` |
| Slow C&M discards counted once per lost frame: a stopped line with every later frame discarded, segments overtaking after a reset, a lost E next to a lost F, a frame with a discarded last segment dropped at once, frames racing a full line queue, and an egress stop with frames queued, on the line and in the window | `hdlc_discard_stopped`, `hdlc_reasm_once`, `hdlc_discard_head`, `hdlc_queue_race`, `hdlc_egress_stop` |
| Receive buffer drop rules (FCS, `tuser`, `tkeep` faults, runts, oversize), each followed by a good frame | `unit_rxq` |
| Parser payload length check against ceil(N_bf x N_c / 8) on every link, bank and container, one check per cycle | `unit_prs_len` |
| CRC-32 of eight-byte words by constant XOR rows against the byte-serial `cj_crc32_d64`, and good and corrupted frames judged by the residue of their last-word byte count | `unit_crc32_rows` |
| Packetizer frames, page accounting, caps, drops, shed, 31-bit sequence wrap, two capped flows written back to back while their pages return and a cap is rewritten | `unit_pkt` |
| Fast C&M ingress alone: CRC-32 and padding against the bench's own CRC, frame, error and policing events | `unit_fcm_ing` |
| Flow counter event intake: every source served in turn when it is the only one with events, merged playout counts added whole | `unit_reg_fcnt_rr` |
| Playout reader with every request of 32 flows lost while the counter unit takes one event in 9 cycles | `unit_pob_events` |
| Merged LOST counts at their worst case: one flow missing 41 times per basic frame of 80 cycles, the writer queue full of late packets, the counter unit taking one event in 11 cycles, every miss counted | `unit_pob_lost_worst` |
| Slow C&M reassembly at the third-frame limit of the window with P_cm 1400 | `dr27_third_frame` |
| Egress stopped and restarted by commits with Ctrl_AxC segments dropped across the restart, no stale control slot played | `egress_restart` |
| AxC packets of the links of a port served in close order: four links with ties and backpressure, a full order queue of 256 entries, failover mid-frame with three links queued, shed and restore, a core reset mid-frame, and the close-to-port time of a lone packet | `unit_sch_order`, `unit_sch_order_failover`, `unit_sch_order_shed`, `unit_sch_order_reset`, `unit_sch_order_lone` |
| Slow C&M input queues per link and port: fill to loss, the data area limit, one link's segments on both ports in one cycle, both ports at line rate, reset mid-traffic; cut and lost segments counted at reassembly; one link's segments on both ports and four links at P_cm 64 forcing drops under full load, with RX_OVERFLOW 0 | `unit_prs_cmq`, `hdlc_cut`, `dr64_both_ports`, `dr64_four_links` |
| Packet grid and method 1 blocks kept across a resynchronization, at N_bf 28, 32 and across the position wrap, and one link resynchronized under full load with the placement rule, its packets on the grid of the activation hyperframe, egress bit-exact after the loss and every AxC packet of the four links within 200 cycles (worst 185) | `unit_axg`, `resync_grid_load` |
| Latency with the containers of a port staggered, with short and with 1518-byte control frames, and the placement example of the interface chapter | `load_full_stagger`, `load_full_long`, `load_example_n10` |
| Link and port counters: byte counters past the 32-bit wrap, and the LINK_ERR, PORT_ERR and FAILOVER summaries, raised by error events and not by frame, byte, TX_HELD or CMT_REFUSED counts | `unit_reg_cnt_wrap` |

## Measured results

The targets are measured by the load tests at four links of T=160 and B=64
with 32 containers of 75 bits each, two links per port, with the MAC model
paced at the 25 Gb/s line rate. Latency is counted from the ingress beat
that completes a packet's last basic frame to its first beat on the port,
against 200 cycles. Every figure below comes from the final `make test` of
this tree (CI time below).

| Target | Figure | Configuration | Test and make target |
|---|---|---|---|
| Throughput: no drop and no underrun over four hyperframes | met, 9.101 to 9.328 Gb/s of AxC payload per link over 149,334 cycles | N_bf 28 (263-byte payloads), slow C&M as the only control flow, 40 us of delay variation | `load_jitter`, `make test` |
| Throughput with every control flow at N_bf 28 | met, 9.085 to 9.328 Gb/s of AxC payload per link, flow counters as the model expects | N_bf 28, slow C&M, VSD and Ctrl_AxC of 640 bytes per hyperframe, fast C&M frames up to 500 bytes | `load_full`, `load_full_stagger`, `make test` |
| Playout delay: zero word variation at the programmed delay | met, every egress sample at its label, delay 29,058 cycles against 29,049 programmed on every link, variation 1 cycle | N_bf 28, 40 us of variation with 0.8 % loss and 0.8 % duplication | `load_jitter`, `make test` |
| Playout after a 40 us hold | met, 572 egress basic frames compared per link, variation 1 cycle, RX_OVERFLOW 0 | one 10 Gb/s link per port at N_bf 28, every RoE frame held for 40 us and then released at the line rate | `load_burst`, `make test` |
| Latency with the placement rule, every control flow | met, worst 185 cycles, no packet of 2,277 per port above 200 | N_bf 28, containers placed by the register chapter's rule, GUARD 193 | `load_full_stagger`, `make test` |
| Latency with the placement rule and long control frames | met, worst 185 and 177 cycles, no packet of 2,277 per port above 200 | N_bf 28, 1,529-byte VSD segments and 1,518-byte fast C&M frames, GUARD 193 | `load_full_long`, `make test` |
| Latency with the consecutive phases of the register chapter's example | missed, worst 219 cycles, 11 of 2,277 packets per port above 200 | N_bf 28, every control flow, GUARD 85 | `load_full`, `make test` |
| Latency of the interface chapter's placement example | missed, worst 389 cycles, 41 of 406 packets above 200 | two links on port 0, two 1,200-bit containers each at N_bf 10, 1,529-byte VSD segments, GUARD 200 | `load_example_n10`, `make test` |
| Latency, other loads | met, worst 47 to 163 cycles | `load_jitter`, `load_burst`, `load_cross`, `load_segments`, `load_m1_blocks` | `make test` |
| Playout writer period, 64 / 256 / 1500-byte packets | 16.9 / 40.4 / 198.9 cycles against port intervals of 20.6 / 55.9 / 284.8 | unit bench, packets queued at once, reader running | `unit_pob_rate64`, `unit_pob_rate256`, `unit_pob_rate1500`, `make test` |

Synthesis and layout run on ASAP7 at the WC corner, unit by unit, because the
whole block does not fit a 24 GB machine in one synthesis run. Each figure
is after OpenROAD's `repair_design` with a fanout limit of 16 and no wires.
Area includes the macros. RTL `522783b` is the RTL of this tree. A unit
built alone carries a 30 % input budget on every port, so its port paths may
not exist inside the block.

| Unit | RTL | Cells | Area (um2) | WC setup slack at 1739 ps | Failing endpoints | Make target |
|---|---|---|---|---|---|---|
| `cj_link` (four in the block) | `522783b` | 539,507 | 141,709 | -1.0 ps | 70 | `make -C syn timing-cj_link` |
| `cj_sch` | `522783b` | 391,967 | 54,561 | -15.1 ps | 4 | `make -C syn timing-cj_sch` |
| `cj_prs` | `04e37da` | 309,806 | 54,818 | +442.1 ps | 0 | `make -C syn timing-cj_prs` |
| `cj_reg` | `ad8a755` | not read | not read | +381 ps | 0 | `make -C syn timing-cj_reg` |
| `cj_hdlc_egr` alone | `04e37da` | not read | not read | +30.2 ps | 0 | `make -C syn timing-cj_hdlc_egr TIMING_UNITS=cj_hdlc_egr SYNTH_UNITS=cj_hdlc_egr` |
| `cj_axc_gather` alone | `e7fc112` | 151,785 | 20,108 | +87.5 ps | 0 | `make -C syn timing-cj_axc_gather TIMING_UNITS=cj_axc_gather SYNTH_UNITS=cj_axc_gather` |
| `cj_bld`, `cj_trk`, `cj_fcm_egr` alone | `8ac2c4c` | 62,441, 4,148, 6,272 | 9,076, 605, 1,389 | +373.0, +575.4, +176.3 ps | 0 | `make -C syn timing-<unit> TIMING_UNITS=<unit> SYNTH_UNITS=<unit>` |

The 70 failing endpoints of `cj_link` all start at its input port
`prs_cm_count` (30 % of the period as input delay, then 30 cells) and end in
the segment length and abort registers of the slow C&M transmitter head. Inside
the block that port is driven from a flop of the parser's input queue output,
so the path carries less than the budget of the unit run, but the unit has
not been timed inside the block. The four failing endpoints of `cj_sch` are the format stage of each port
engine (`a_first_s1` into `crc_s2`, 36 levels), which the scheduler change of
this tree does not touch and which kept +133 ps on earlier RTL. `cj_prs` was
timed on its input queue change and `cj_reg` on older RTL, and neither has
changed since in a way that was timed again. The block has not been
assembled from netlists of one RTL commit (`make -C syn synth-top-hier`), so
there is no whole-block figure.

Layouts at full size (`make -C syn pnr-<unit>`, read by `make -C syn
layout-summary-<unit>`) with every signal net routed and no router DRC
violation:

| Unit | RTL | WC setup / BC setup | WC hold / BC hold | Summary |
|---|---|---|---|---|
| `cj_hdlc_egr` | `b738eac` | +9.4 / +367.6 ps | +57.3 / +20.7 ps | passes |
| `cj_fcm_egr` | `cbe635b` | +65.5 / +648.1 ps | +38.6 / +13.9 ps | passes |
| `cj_hdlc_ing` | `cbe635b` | +171.2 / +798.6 ps | +69.9 / +16.7 ps | passes |
| `cj_fcm_ing` | `cbe635b` | +61.6 / +719.7 ps | +53.6 / +6.7 ps | passes |
| `cj_prs_rxq` | `817c768` | +137.9 / +484.9 ps | +75.9 / -7.6 ps | fails on BC hold (TNS -83.8 ps) |

Each layout ran on the RTL named, which is older than this tree for every
unit. `make -C syn netlist-sim` passed on the `cj_hdlc_egr` netlist of
`3164699` and was not run on this tree.

## Coverage

`make test` builds every bench with Verilator line and user coverage, and
`make coverage` merges the data of the tests of `dv/tests.txt` and checks the
target: 90 % of lines and branches in every unit after the exclusions of
`dv/coverage_waivers.txt`, each with its reason, and a count above zero for
every cover point of the test plan that is not waived there. It writes
`BUILD/coverage/summary.txt` with the figures per file, per unit and per
cover point. Only the design and the cover point checkers are instrumented.
The figures below come from the CI run of this tree, over every test of
`dv/tests.txt` (the tests of `make test-long` add none).

| Unit | Lines | Branches |
|---|---|---|
| trk | 99.1 % (213/215) | 98.7 % (77/78) |
| cwd | 100.0 % (113/113) | 100.0 % (38/38) |
| hdlc | 99.8 % (830/832) | 96.6 % (311/322) |
| fcm | 100.0 % (246/246) | 99.2 % (125/126) |
| axc | 99.6 % (807/810) | 99.3 % (275/277) |
| pkt | 100.0 % (543/543) | 99.3 % (296/298) |
| sch | 98.6 % (1387/1406) | 98.7 % (467/473) |
| prs | 99.9 % (751/752) | 99.2 % (262/264) |
| pob | 98.5 % (871/884) | 97.9 % (323/330) |
| bld | 99.4 % (500/503) | 97.6 % (201/206) |
| reg | 98.4 % (725/737) | 96.7 % (262/271) |
| top | 100.0 % (10/10) | 100.0 % (4/4) |
| shared | 100.0 % (69/69) | 100.0 % (22/22) |

Of the 86 cover points of the test plan, 85 are hit and `c_lev_fco_crc` is
waived, because the ports cannot produce FCO_CRC. The count of every point is
in the summary.

## Known issues

| Item | Reason |
|---|---|
| failing tests | the tests of `dv/tests.txt` and `dv/tests_long.txt` that fail are listed one by one in `dv/known_issues.txt` |
| latency target | met with the register chapter's placement rule (`load_full_stagger`, `load_full_long`); missed with the consecutive phases of its older example (`load_full`, `load_full_cross`, 219 cycles) and with the interface chapter's N_bf 10 example (`load_example_n10`, 389 cycles), whose cause is not analysed; `load_full_nbf48_g200` of `make test-long` missed at 237 cycles on the RTL before the close-order scheduler and was not run on this tree; the random seeds check a looser bound than 200 cycles, because their framers are not aligned |
| port gap check | it cannot see a commit of another link in progress, so software commits links that share a port one at a time |
| port gap placement | the check's run length ignores the 48-cycle close-to-port depth and where in the basic frame a container closes, so it accepts placements that miss the latency target (`load_full`) |
| unchecked registers | FCO_CRC cannot be produced from the ports, so it is only checked at zero |
| design review rows without a test | findings 36 and 44 of `doc/design_review.rst` are software rules and are not tested, and finding 2 has no test beyond the playout limit |
| slow C&M abort test | `regs_cnt_link` sends an aborted frame long enough to leave in segments, which reaches the abort cover points, and no longer one that is dropped whole for its length |
| `make formal` | every proof runs at a reduced size, and some are bounded (`doc/formal.rst` gives the sizes and depths); the playout proof that a play is never stale does not close (abc pdr timed out at 170 s at the smallest size) and is checked only by its twin in the playout checker; the order queue of the scheduler has no proof, only its checker |
| timing and layout | see Synthesis and layout above; the block is synthesized unit by unit and assembled hierarchically, never whole; no top-level test runs on a netlist, because Icarus cannot compile the top-level bench and no block netlist at reduced size exists |
| flop arrays | the scalar banks in `cj_reg`, the packetizer's sequence starts, the gather's container table and the builder's map copy stay in flops because many entries are read in one cycle |
| playout writer rate | a packet of more than about 200 slots (N_c below about 10 bits at 256-byte payloads) cannot keep up with a port, because the writer sets at most four slots per cycle |
| slow C&M reassembly | the window has 32 numbers and `floor((16384 - L)/P_cm)` places, so more than 31 segments in 40 us, or a run of short frames at large `P_cm` behind a late segment, drops the frame in progress (design review finding 27) |
| slow C&M line rate | the SCM_RATE refusal is only as good as the programmed BF_CYCLES |
| slow C&M discards | HDO_REASM misses a frame none of whose segments reassembly saw, counts once for two frames when the E of one and the F of the next are both lost, and can count a frame more than once after a slow C&M input queue has run out of its 64 entries (interface chapter, slow C&M flow) |
| slow C&M first-segment bit | a far end that does not set the first-segment bit of the extended header gets no slow C&M frame through |
| late commit | the LABEL check does not look at the playout window, so software must commit more than `ceil(D/256) + 1` hyperframes before h (design review finding 49) |
| egress pull | a framer that pulls faster than the link rate gets counted underruns, not a faster stream |
| size parameters | only the full size is simulated; reduced sizes have been elaborated or linted only, and the gather's grid keeper assumes at least 4 containers |
| close-to-port depth | an AxC packet's first beat can come up to 51 cycles after its closing ingress beat with nothing ahead of it, against the 48 cycles of the interface chapter; not analysed |
| close order and AxC tokens | AxC packets no longer use their token buckets, which are still refilled by the bucket walk but never read; the register chapter's FLOW rate words apply to the control flows only |
| parser size | the slow C&M input queues keep their eight 64-entry segment queues in flops, so `cj_prs` is about three times its earlier cell count (309,806 cells) |
| slow C&M after a P_cm change | P_cm may only change while egress is disabled (design review row 79), a software rule with no test |
| one link's AxC on both ports | one link's 1500-byte AxC packets arriving back to back on both ports can fill the receive buffers through the playout output (design review row 77), not fixed |
| far-end fast C&M policer | the egress burst must cover frames that the far end holds and the network bunches (interface chapter, fast C&M toward the framer); with a smaller burst frames are dropped and counted as FCO_POLICE |
| out-of-line test tasks | with the test tasks out of line, a nonblocking assignment made in a fork branch that ends before `disable fork` was lost once (`regs_apb`), so tests make such an assignment again after `disable fork` |
| surviving mutants | M24 is shown equivalent by eqy at reduced size (`dv/mutants/survivors.tsv`), and M18 and M20 are waived with reasons in `dv/mutants/waived.tsv` |
