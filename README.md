# Cheongju-RoE

Cheongju-RoE is a four-link, structure-aware CPRI-over-Ethernet mapper and
demapper. Each link's basic-frame word stream is split into AxC, slow C&M,
VSD, Ctrl_AxC and fast C&M flows, carried as RoE packets over two 64-bit
AXI4-Stream Ethernet ports, and rebuilt at the far end with a fixed
programmed delay out of a 64 KB playout buffer per link. Software configures
every link at run time over APB, and a new configuration takes effect at a
hyperframe boundary.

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

## Features

- Four CPRI links with word widths of 8 to 64 bits and payload rates up to
  10 Gb/s, each set per link at run time.
- 1 to 32 AxC containers per link in packed position under mapping methods 1
  and 3, with programmable position, width and stuffing masks.
- Sync word removed at ingress, and sync word, HFN and BFN regenerated at
  egress. The S bit marks each new hyperframe.
- Slow C&M as RoE control packets (subtype 0x10) with HDLC flags and FCS
  stripped and regenerated, frames ending off a byte boundary, and
  segmentation and reassembly by sequence number.
- VSD (subtype 0x11) and Ctrl_AxC (subtype 0x12) in packets of their own.
- Fast C&M as native Ethernet frames. The CRC-32 is appended toward Ethernet
  and checked and stripped toward the framer, and both directions are
  policed.
- A 31-bit sequence number or timestamp per flow, and every loss and
  duplicate counted.
- Playout buffer indexed by position, which absorbs 40 us of delay variation
  and reordering and fills lost spans with zeros that are counted.
- Egress scheduler for up to 136 flows on two ports, with AxC packets in
  close order, a guard band for long control frames, per-flow page caps and
  port failover with link shedding.
- Flow, link and port counters, interrupts, and commit refusals with a
  reason code.

Ports, frames and registers are specified in the interface chapter. The
test plan lists the test that reaches each feature and corner case.

## Repository

| Path | Content |
|---|---|
| `rtl/` | Verilog-2005 RTL, one module per file, file list `cj_roe_top.f` |
| `rtl/include/` | constants, the register table `cj_regs.tsv` and the register map generated from it |
| `dv/` | top-level testbench `tb_top` with the reference model and BFMs, unit benches, bound checkers, test lists, mutant table and scripts |
| `doc/` | architecture, interface, registers, playout buffer, design review, test plan, formal proofs and implementation notes |
| `sw/` | C register header `cj_roe_regs.h`, generated from the register table |
| `syn/`, `formal/`, `model/` | synthesis and layout set-up, SymbiYosys proofs, Murphi models |

## Sizes and parameters

| Item | Value |
|---|---|
| CPRI links | 4, each with its own framer word stream in both directions |
| Flows per link | 36 (32 AxC containers, VSD, Ctrl_AxC, slow C&M and fast C&M) |
| Ethernet ports | 2, 64-bit AXI4-Stream, 25 Gb/s MAC outside the block |
| Playout buffer | 64 KB per link, 256 KB in all |
| TX packet buffer | 256 pages of 256 bytes per link |
| Core clock | `clk`, 575 MHz (1739 ps) |
| APB clock | `pclk`, 100 MHz (10000 ps), 18-bit byte address |

Every count that sets the size of a unit is a parameter whose default is the
full size. Smaller values are meant for synthesis and layout of a unit
alone, and only the full size is simulated.

| Unit | Parameter | Default |
|---|---|---|
| `cj_axc_gather`, `cj_axc_scatter` | `AXC_N` | 32 |
| `cj_pkt` | `PAGES` | 256 |
| `cj_pob` | `FLOW_AW`, `SLOT_AW`, `RING_AW` | 5, 10, 13 |
| `cj_prs_rxq` | `FIFO_AW`, `DESC_AW` | 9, 6 |
| `cj_hdlc_egr` | `RING_AW`, `SEG_AW` | 14, 5 |
| `cj_sch_queue` | `FLOWS` | 36 |
| `cj_sch_order` | `DEPTH_AW`, `STAMP_W` | 8, 16 |
| `cj_bld` | `SLOT_W` | 2 |
| `cj_reg` | `LINKS` | 4 |

## Running

CI runs `.ci/run`, which installs what the checks need, runs
`make lint elab` beside `make test`, then `make coverage`, `make formal` and
`make mutants`, and prints the wall and processor time of each stage. A stage
that fails fails CI. Build output goes to `BUILD` (default `build/`), and
`JOBS` sets the number of parallel tests.

| Target | What it does | Needs |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the top level, Verible format of every RTL file, and `lint-docs` (generated register files against their table, the table against the register chapter, top-level ports against the interface chapter) | verilator, slang, verible-verilog-format, python3 |
| `make elab` | Yosys reads the design and fails on a latch, a combinational loop, an undriven or a multiply driven net | yosys |
| `make test` | builds the benches of `dv/benches.txt` with coverage and runs the tests of `dv/tests.txt` | verilator, python3 with scapy, ccache if installed |
| `make test-long` | the long loads, extra seeds and sweeps of `dv/tests_long.txt`, run before a release | as `make test` |
| `make coverage` | merges the data of the last `make test` and checks the coverage target | verilator_coverage |
| `make formal` | the SymbiYosys proofs of the formal chapter, each at a reduced size and under its own time limit | sby, yosys, bitwuzla, abc |
| `make mutants` | applies each row of the mutant table to a copy of the RTL and runs the row's test | as `make test` |
| `make model` | the Murphi models of the playout buffer, five minutes each (outside CI) | rumur, cc |
| `make synth` | synthesis on ASAP7 unit by unit, timed in OpenSTA before buffering (outside CI) | OpenROAD-flow-scripts in `FLOW_HOME` |
| `make timing` | timing of the unit netlists after buffering: setup and recovery at WC, removal at WC and BC, hold at BC (outside CI) | as `make synth` |
| `make pnr` | the stock flow to a routed layout for every unit of `PNR_UNITS` (outside CI) | as `make synth` |
| `make -C syn layout-summary-<unit>` | reads a finished layout and fails on a missing figure, an unrouted net, a router DRC violation, negative setup, hold, recovery or removal slack at WC or BC, or a port without both delays | as `make synth` |
| `make -C syn netlist-sim` | the slow C&M transmitter bench on the `cj_hdlc_egr` netlist, the X-start reset check of each unit netlist in the block, and `loopback` on the `cj_prs` netlist in the block (implementation notes) | iverilog, verilator, the ASAP7 cell models in `FLOW_HOME`, the unit netlists of `make synth` and of `make -C syn synth-cj_hdlc_egr SYNTH_UNITS=cj_hdlc_egr`, scapy for the loopback |

`make regs` rewrites the register header, the RTL register map and the
testbench constants from the register table, and `make ram-macros` checks
the macro counts of the one-port RAM wrapper. A single test runs with
`python3 dv/run_tests.py --build DIR --jobs N TEST ...`. Test tasks carry the
Verilator metacomment `/*verilator no_inline_task*/`, so a new test is a task
with the metacomment, a line in its file's dispatcher and a line in a test
list.

## Measured results

The load tests run four links at T=160 and B=64 with 32 containers of 75
bits, two links per port, with the MAC model paced at 25 Gb/s. Latency is
counted from the ingress beat that completes a packet's last basic frame to
the packet's first beat at the port. Tests that fail are listed in
`dv/known_issues.txt` with their reason and the kinds of error they may
report (a missed latency bound, for example). Any other error, a crash, a
time-out, the cycle watchdog, an assertion or a failed post-check still fails
such a test in CI.

| Target | Figure | Configuration | Measured by |
|---|---|---|---|
| Throughput: no drop and no underrun over four hyperframes | met, 9.101 to 9.328 Gb/s of AxC payload per link over 149,334 cycles | N_bf 28 (263-byte payloads), slow C&M, 40 us of delay variation | `load_jitter`, `make test` |
| Throughput with every control flow | met, 9.085 to 9.328 Gb/s per link, flow counters as the model expects | N_bf 28, slow C&M, 640 bytes of VSD and Ctrl_AxC per hyperframe, fast C&M frames up to 500 bytes | `load_full`, `load_full_stagger`, `make test` |
| Playout delay: every sample at its ingress position plus the delay | met, every egress sample at its label, delay 29,058 cycles against 29,049 programmed on every link with 1 cycle of variation | N_bf 28, 40 us of variation (up to 21,000 cycles of network delay and 2,000 of receive line wait), 0.8 % loss and 0.8 % duplication | `load_jitter`, `make test` |
| Playout after a 40 us hold | met, 572 egress basic frames per link compared, RX_OVERFLOW 0 | one 10 Gb/s link per port, every frame held 40 us and released at line rate | `load_burst`, `make test` |
| Latency within the fill time plus 200 cycles | met, worst 185 cycles, none of 2,277 packets per port above 200 | N_bf 28, every control flow, placement rule of the register chapter, GUARD 193 | `load_full_stagger`, `make test` |
| Latency with long control frames | met, worst 187 and 177 cycles | as above with 1,529-byte VSD segments and 1,518-byte fast C&M frames | `load_full_long`, `make test` |
| Latency with the consecutive phases of the register chapter's example | missed, worst 219 cycles, 13 and 11 of 2,277 packets above 200 on ports 0 and 1 | N_bf 28, every control flow, GUARD 85 | `load_full`, `make test` |
| Latency of the interface chapter's placement example | missed, worst 389 cycles, 41 of 406 packets above 200 | two links on port 0, two 1,200-bit containers each at N_bf 10, 1,529-byte VSD segments, GUARD 200 | `load_example_n10`, `make test` |
| Latency of that example at the GUARD of the rule, with frames the port gap check accepts | missed, worst 309 cycles, 31 of 406 packets above 200 | as above, GUARD 142, 1,229-byte VSD segments and 1,218-byte fast C&M frames | `load_example_n10_short`, `make test-long` |
| Latency of random loads placed by the rule | met, worst 82 and 109 cycles (seed 1), 53 to 145 over seeds 1 to 12 | random configurations, aligned framers, GUARD from the close times | `load_rand_s1`, `make test`; seeds 2 to 12 of `make test-long` |
| Latency, other loads | met, worst 47 to 167 cycles | loads with delay variation, a 40 us hold, both ports per link, control segments and method 1 blocks | `load_jitter`, `load_burst`, `load_cross`, `load_segments`, `load_m1_blocks`, `make test` |
| Playout writer period at 64, 256 and 1,500-byte packets | 16.9, 40.4 and 198.9 cycles against port intervals of 20.6, 55.9 and 284.8 | unit bench, packets queued at once, reader running | `unit_pob_rate*`, `make test` |
| Coverage: 90 % of lines and branches, every cover point | met, lowest unit 97.8 % of lines (sch) and 97.8 % of branches (hdlc), 85 of 86 cover points hit, `c_lev_fco_crc` waived | every test of `dv/tests.txt` | `make coverage` |
| Formal proofs | 7 of 7 pass in 79 s with five jobs, the play-fresh property of the playout window is not in the target | reduced sizes and depths of the formal chapter | `make formal` |
| Mutants: 30 rows, at most two waived | 27 killed, M24 shown equivalent by eqy, M18 and M20 waived | mutant table of `dv/mutants/` | `make mutants` |
| Protocol models under five minutes | pass, message model 5,358 and 45,594 states under 1 s, pipeline model 672,694 states in 26 s | sizes of the playout chapter | `make model` |
| Lint and elaboration without warnings, latches, loops or bad nets | pass | whole top level | `make lint`, `make elab` |

### Sign-off

| Target | Figure | Configuration | Measured by |
|---|---|---|---|
| Synthesis and timing at 575 MHz with no negative slack | met for the block, +41.3 ps, and unit by unit, worst +41.3 ps (`cj_link`), with recovery and removal met at WC and BC (below) | WC corner, after buffering | `make synth`, `make timing`, `make -C syn timing-top-hier` |
| Layout: every net routed, no DRC violation, no negative setup or hold slack at WC and BC | met for seven units at full size, recovery and removal included. `cj_bld`, `cj_axc_gather`, `cj_axc_scatter`, `cj_pkt`, `cj_pob`, `cj_sch`, `cj_prs` (apart from `cj_prs_rxq`) and `cj_reg` have no layout (Layouts below) | full size, one `config.mk` and SDC | `make pnr`, `make -C syn layout-summary-<unit>` |
| Netlist from X leaves reset with every control output known | met for the `cj_link`, `cj_sch`, `cj_prs` and `cj_reg` netlists of this tree, each with the other units as RTL of this tree, and for the `cj_hdlc_egr` netlist of this tree in its own bench. The whole block netlist does not build in 10 GB in Icarus | one unit netlist at a time, idle inputs | `make -C syn netlist-sim-reset-<unit>`, `make -C syn netlist-sim-hdlc-egr` |
| Netlist passes a top-level test | `loopback` passed with the `cj_prs` netlist of this tree in the block and the other units as RTL of this tree, slow C&M and AxC bit-exact. The whole block netlist needs about 45 GB in Verilator | two-state cell models | `make -C syn netlist-sim-loopback` |
| CI time: all six stages in half an hour, and within 120 minutes on two cores | missed by 85 s, 1,885 s on eight cores (`make test` 1,455 s, `make mutants` 336 s, `make formal` 79 s); met on two cores, 5,381 s (CI time below) | clean clone, empty HOME, eight cores; two cores with `taskset -c 0,1` | `.ci/run` |

### Synthesis and timing

Synthesis runs on ASAP7 at the WC corner (SS, 0.63 V, 100 C), unit by unit,
because the whole block needs more than 20 GB in yosys. Each figure is after
the buffering pass of `make timing` (fanout limit 16, no wires), and areas
include the macros. A unit built alone carries a 30 % input and output
budget on every port. Every netlist is of the RTL of this tree: `cj_link`
was synthesized at `389a8fc`, and `cj_prs`, `cj_sch` and `cj_reg` at
`30b94f7`, and none of their files has changed since. Clocks are ideal, so
the removal and hold figures leave out the clock tree, and hold is repaired
only in a layout.

| Unit | Cells | Area (um2) | WC setup slack at 1739 ps | Failing endpoints | Recovery WC | Removal WC / BC | Hold BC, unrepaired | Make target |
|---|---|---|---|---|---|---|---|---|
| `cj_link` (four in the block) | 525,160 | 140,922 | +41.3 ps | 0 | +897.6 ps | +73.4 / +53.7 ps | -10.6 ps | `make -C syn timing-cj_link` |
| `cj_sch` | 374,393 | 51,988 | +61.5 ps | 0 | +920.4 ps | +84.7 / +59.1 ps | -0.5 ps | `make -C syn timing-cj_sch` |
| `cj_prs` | 320,089 | 56,189 | +466.9 ps | 0 | +945.7 ps | +65.3 / +49.8 ps | -8.7 ps | `make -C syn timing-cj_prs` |
| `cj_reg` | 161,435 | 27,205 | +447.3 ps (`pclk` +1,483.5 ps) | 0 | +980.9 ps | +9.1 / +20.3 ps | -8.7 ps | `make -C syn timing-cj_reg` |

The `pclk` figure of `cj_reg` is that of the bridge answer paths (`eng_rdata`
to `apb_rdata_q`) under their 1739 ps maximum delay.

`make -C syn synth-top-hier` assembles the block netlist from the four unit
netlists above and a top-level shell: 2,657,380 cells with macros before
buffering. The `cj_link` netlist is built with LINK 0 and stands for all
four links. After the same buffering (`make -C syn timing-top-hier`) the
block has 2,953,470 cells and 698,631 um2, and its WC setup slack is
+41.3 ps with no failing endpoint. The worst path is the fast C&M ingress
CRC inside each link (`u_fcm_ing/fin_crc`), 33 levels, the same path as in
`cj_link` alone, and the next, +60.6 ps, lies inside `cj_sch`. The path from the
parser's dispatcher into the fast C&M FIFO count of each link ends at the
input stage of `cj_fcm_egr`. The release of the core reset meets recovery
at WC by +1,376.3 ps and removal by +62.3 ps at WC and +22.7 ps at BC, and
hold at BC before any repair is -10.6 ps.

### Layouts

`make pnr` lays out the units below at full size from one `config.mk` and
SDC. Hold is repaired with a 20 ps margin, and the hold buffer cap of the
resizer is lifted (`syn/hold_buffers.tcl`), because a unit laid out alone
gets hold chains on every registered input against the ideal-clock input
delay. Every signal net is routed with no router DRC violation, every port
has both delays, and the summary of each passes, recovery and removal
included. Every unit was laid out from the files of this tree.

| Unit | Cells (synthesis / laid out) | Area (um2) | WC setup / BC setup | WC hold / BC hold | Recovery WC / BC | Removal WC / BC |
|---|---|---|---|---|---|---|
| `cj_trk` | 3,696 / 24,134 | 4,567 | +159.7 / +713.9 ps | +56.6 / +17.9 ps | +879.6 / +1,027.1 ps | +102.6 / +51.3 ps |
| `cj_prs_rxq` | 42,149 / 42,343 | 7,022 | +134.0 / +473.8 ps | +75.9 / +8.5 ps | +637.1 / +915.3 ps | +128.3 / +57.0 ps |
| `cj_cwd` | 5,799 / 18,537 | 3,076 | +193.6 / +713.5 ps | +65.9 / +13.3 ps | +787.1 / +999.1 ps | +98.5 / +58.5 ps |
| `cj_fcm_egr` | 5,126 / 17,919 | 2,947 | +50.6 / +637.9 ps | +75.8 / +20.5 ps | +825.1 / +1,020.7 ps | +130.0 / +66.0 ps |
| `cj_hdlc_ing` | 8,820 / 25,322 | 3,949 | +145.1 / +777.1 ps | +71.3 / +16.3 ps | +771.1 / +983.5 ps | +116.6 / +58.2 ps |
| `cj_fcm_ing` | 8,878 / 28,672 | 5,111 | +62.6 / +693.1 ps | +71.6 / +24.3 ps | +891.0 / +1,054.8 ps | +107.0 / +54.0 ps |
| `cj_hdlc_egr` | 26,432 / 84,617 | 16,684 | +3.8 / +350.6 ps | +74.8 / +21.3 ps | +482.9 / +860.6 ps | +261.8 / +110.6 ps |

No unit has been laid out at a reduced size, because the unit benches fix
the full size, so no test would run at the reduced one.

### CI time

On eight cores `.ci/run` took 1,885 s and used 11,338 s of processor time,
with a netlist simulation build beside it. The tests of `make test` add up
to 8,577 s, of which 930 s are the 20 newest. On two cores (`taskset -c
0,1`, nothing else running on those cores) it took 5,381 s: `make test`
4,408 s, `make mutants` 869 s and `make formal` 87 s.

## Known limits

- `.ci/run` takes 1,885 s on eight cores of this machine, just above the
  half hour (CI time above).
- The latency target is met with the placement and GUARD rules of the
  register chapter on every load that keeps its ports busy through each
  close. The port gap check ignores the close-to-port depth and where in
  the basic frame a container closes, so it also accepts placements that
  miss the target (`load_full`, `load_full_cross`, `load_example_n10`, and
  `load_full_nbf48_g200` of `make test-long`).
- The guard lets a non-AxC frame longer than the slack start 27 to 52
  cycles after an AxC close of an idle port, ahead of the packet of that
  close, so that packet misses 200 cycles even where the placement follows
  the rules (`load_example_n10_short`, 309 cycles). The interface chapter
  holds such a frame for 64 cycles after every close. The cause is not yet
  found in the RTL.
- A lone AxC packet can reach the port up to 51 cycles after the ingress
  beat that completes its last basic frame, against the D of 48 cycles of
  the interface chapter. Counted from its close, the earlier beat that
  carries the container's last byte, it took up to 61 cycles. The cause has
  not been analysed.
- The FLOW rate words apply to the control flows only, because AxC packets
  leave in close order.
- The port gap check cannot see a commit of another link, so software
  commits links that share a port one at a time. GUARD, PORT_RATE and
  BF_CYCLES change only while every link on the port has ingress disabled.
- The LABEL check does not look at the playout window, so software commits
  more than `ceil(D/256) + 1` hyperframes before h.
- A live commit keeps the AxC packet grid and method 1 blocks of the
  containers it leaves alone. A commit that changes N_bf sets a new origin
  at h for every container, so each open packet is discarded and method 1
  blocks of more than 256 basic frames count from h. Software chooses the h
  of such a commit a whole number of blocks after the previous origin. A
  commit that does not is accepted, and the stuffing then moves against the
  source's blocks without any count.
- The latency target holds for framers that spread a basic frame's beats
  evenly. The guard's close estimate follows that rhythm, so with every
  beat of a basic frame on consecutive cycles a close can come up to 110
  cycles before the estimate at T=160 and B=64. No latency test runs with
  such a framer.
- An AxC packet that closes in the first basic frame after a restart of the
  packet grid (a resynchronization, a commit that changes containers or
  N_bf, the first start) can leave up to about 71 cycles later than the
  46 to 61 cycles of a lone packet, while the gather flushes and restarts.
- A VSD or Ctrl_AxC packet that is open at a resynchronization is completed
  with bytes of the hyperframe where the tracker takes data again, and the
  far end plays them as valid. The packetizer has no resynchronization
  input for control flows.
- A live commit that changes L loses or repeats control hyperframes, so
  software changes L only while egress is disabled.
- The RING check looks at the pending bank alone, so software keeps a
  pending-bank ring off the rings that other flows use in the active bank
  while egress runs.
- An AxC packet discarded at a bank change or a resynchronization uses a
  sequence number but counts in no transmit counter, so TX_PKTS and TX_DROP
  fall short of the numbers used. When the commit also disables the
  container, the far end sees no gap either.
- The playout window holds `D - N_bf - margin` basic frames of variation,
  and N_bf that does not fit D is refused. A packet of more than about 200
  slots cannot keep up with a port, because the writer sets at most four
  slots per cycle.
- One link's 1,500-byte AxC packets arriving back to back on both ports can
  fill the receive buffers, and frames of every link on those ports are then
  dropped as RX_OVERFLOW.
- Slow C&M reassembly has 32 numbers and `floor((16384 - L)/P_cm)` places,
  so more than 31 segments in 40 us, or a run of short frames at a large
  `P_cm` behind a late segment, drops the frame in progress. `P_cm` changes
  only while egress is disabled.
- A far end that does not set the first-segment bit of the slow C&M
  extended header gets no slow C&M frame through. HDO_REASM can miss or
  double-count a frame in the cases the interface chapter lists.
- The SCM_RATE refusal is only as good as the programmed BF_CYCLES, and the
  egress fast C&M burst must cover the frames that the far end holds and the
  network bunches.
- A framer that pulls faster than the link rate gets counted underruns.
  FCO_CRC cannot be produced from the ports and is checked only at zero.
- Reduced sizes have been elaborated and linted only, and the gather's grid
  keeper assumes at least 4 containers.
- Formal proofs run at reduced sizes and some are bounded. The play-fresh
  property of the playout window does not close and is checked only by its
  twin in the playout checker. The scheduler order queue has no proof, only
  its checker.
- The block is synthesized unit by unit. The assembled block netlist is
  too large to simulate here, so the
  netlist checks run on one unit netlist at a time with the other units as
  RTL, where an unknown crossing into an RTL neighbour can be hidden. The
  loopback test ran with the other units as RTL from before the input
  stage of `cj_fcm_egr`.
- Seven units are laid out. `cj_bld`, `cj_axc_gather`, `cj_axc_scatter`,
  `cj_pkt`, `cj_pob`, `cj_sch`, `cj_prs` and `cj_reg` have no layout, and
  `cj_hdlc_egr` meets WC setup after routing by only +3.8 ps.
- The design review rows that are software rules have no test (see the
  design review chapter).
