# Cheongju-RoE

Cheongju-RoE is a four-link, structure-aware CPRI-over-Ethernet mapper and
demapper. Each link's basic-frame word stream is split into AxC, slow C&M,
VSD, Ctrl_AxC and fast C&M flows, carried as RoE packets over two 64-bit
AXI4-Stream Ethernet ports, and rebuilt at the far end with a fixed
programmed delay out of a 64 KB playout buffer per link.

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
| `rtl/include/` | `cj_defs.vh` constants, `cj_regmap.vh` register map |
| `dv/tb/` | top-level testbench, reference model and tests |
| `dv/unit/` | unit benches of the gather, HDLC engine and packetizer |
| `dv/sva/` | bound assertion checkers, one per unit |
| `dv/scripts/` | pcap check with a scapy RoE layer |
| `dv/mutants/` | mutant table and its scripts |
| `doc/` | architecture, interface specification, registers, playout buffer, design review, formal and implementation notes |
| `sw/` | C register header |
| `syn/`, `formal/`, `model/` | synthesis and layout setup, SymbiYosys proofs, Murphi models |

## Use

The test command is `make lint elab test`. CI runs `.ci/run`, which installs
what it needs, runs that command and then `make mutants`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the whole top level, warnings are errors |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | builds and runs the benches of `dv/benches.txt` with the tests of `dv/tests.txt` |
| `make test-long` | runs the longer seeds and the payload sweep of `dv/tests_long.txt` on the same benches |
| `make mutants` | applies each row of the mutant table to a copy of the RTL and runs the test named in the row |
| `make model` | Murphi models of the playout buffer (outside CI, needs the Debian package `rumur`) |
| `make formal` | SymbiYosys proofs (outside CI for now) |
| `make synth`, `make timing`, `make pnr` | synthesis, WC timing after buffering, and layout on ASAP7 (outside CI) |

## Features

All eleven units are in place in their final microarchitecture, and every
link instance carries both directions. What runs at the top level today,
with the test that shows it:

| Feature | Test |
|---|---|
| AxC round trip, one and two containers, T=0 and T=1, bit-exact egress at a constant delay, pcap and FCS check | `loopback`, `hf_inside`, `seq_wrap` |
| Hyperframe start inside an AxC packet, grid with phases | `hf_inside` |
| Slow C&M frame ending off a byte boundary over three packets, with a repeated or lost middle segment | `scm_split3`, `scm_split3_dup`, `scm_split3_loss` |
| Fast C&M round trip with CRC-32 appended, checked and stripped | `fcm_roundtrip` |
| VSD and Ctrl_AxC round trip with the hyperframe lag | `vsd_ctrl` |
| All four links at word widths from 8 to 64 bits | `wide_sweep1`, `wide_sweep2` |
| Gather bit-exact at T=160/B=64 with 32 containers of 75 bits and N_bf=27, T=128/B=16, method 1 and 3 stuffing | `unit_axg` |
| HDLC receive and transmit against a bit-serial model, both bit orders; slow C&M reassembly of whole runs from the first segment, frames of 32 and 33 segments, reset in mid-frame, a third frame overtaking the first, lost and late segments, idle jumps and restarts of the sequence number, and its wrap | `unit_hdlc` |
| Receive buffer drop rules (FCS, `tuser`, `tkeep` faults, runts, oversize), each followed by a good frame | `unit_rxq` |
| Packetizer frames, page accounting, caps, drops, shed, 31-bit sequence wrap | `unit_pkt` |
| Statistics and interrupts read through APB: link, port and flow counters driven by their events, interrupt causes with mask and W1C, commit at the activation label with its refusal reasons, APB access rules and resets | `regs_irq`, `regs_cnt_flow`, `regs_cnt_link`, `regs_shed`, `regs_rx_overflow`, `regs_commit`, `regs_commit_wrap`, `regs_tables`; `regs_apb` fails, see `dv/known_issues.txt` |

`make test` prints the result of every test. A test that fails on the design
stays in the suite and is named in `dv/known_issues.txt` with its reason.
| Commit validation against the refusal table, including BUSY | `load_refuse_s1` |
| Packets of one link arriving on both ports in the same cycles | `load_cross` |

`make test` prints the result of every test. A test that fails on the design
stays in the suite and is named in `dv/known_issues.txt` with its reason.

The top-level bench is built with the model at `-O1`, except the file that
holds the compiled test sequence, which is built at `-O0` because it is one
very large function. `CJ_VERILATOR_FLAGS="-CFLAGS -O0"` in the environment
builds everything at `-O0`, which is quicker to build and slower to run.

## Measured results

No target figure has been measured yet. The tests for throughput with four
links at 10 Gb/s, egress delay under 40 us of delay variation and
reordering, and ingress-to-wire latency are written, but on today's design
they stop before they print a figure (see the table below). What `make test`
checks today is that no egress beat ever slips from its label, and that the
time from a basic frame's first ingress byte to its first egress byte stays
within one beat interval of its first value in every top-level test (for
example 4025 to 4026 cycles over 996 basic frames in `loopback`), the beat
interval being set by the framer's pull cadence.

The playout unit testbench measures the writer with packets queued at once
and the reader running: 40.4 cycles per 256-byte packet and 198.9 cycles
per 1500-byte packet, against 55.9 and 284.8 cycles between packets at one
port's line rate, and 49.8 cycles per 256-byte packet of 128 slots.
Simulation speed of the top-level bench, `loopback` (403 us, 231,600 cycles)
started at the same time from both builds on a shared, loaded machine:

| Build | Wall time | Cycles per second |
|---|---|---|
| everything at `-O0` (before) | 628 s | 369 |
| model at `-O1`, test sequence at `-O0` (now) | 93 s | 2,484 |

The speed-up is 6.7 times. The bench build took 331 to 644 s on that machine.

The load tests draw random link configurations on fixed seeds
(`load_rand_s*`: word and beat width, containers with method 1 and 3
stuffing, N_bf, phases, T, subchannel map, window, delay and ports per
link), run four links at 10 Gb/s with throughput and latency figures
(`load_full*`), add 40 us of delay variation with loss and duplication
(`load_jitter`) or a 40 us burst (`load_burst`), and cut VSD and Ctrl_AxC
into seven segments per hyperframe (`load_segments`). As run on today's
design (one run each):

| Test | Result |
|---|---|
| `load_refuse_s1` | passes, 28 commits with reasons 0, 1, 3 to 9 as the refusal table predicts |
| `load_cross` | passes; both ports carry packets of the same link in about 4,250 cycles per link |
| `load_rand_s1`, `load_rand_s2` | stop on the playout buffer assertions `a_val_read_single` and `a_val_write_single` |
| `load_segments` | stops on `a_val_write_single` shortly after egress starts |
| `load_rand_s3` | stops on `a_val_read_single`; the first packets of one link were played as zeros before that |
| `load_full`, `load_full_cross` | stop on `a_val_read_single` 0.7 hyperframe after egress starts, before any figure is printed |
| `load_full_long` | AxC data of one container missing from HFN 1 X 164 of link 2, then `a_val_read_single` |
| `load_jitter` | stops on `a_val_read_single` on link 3 |
| `load_burst` | RX_OVERFLOW 94 on port 0 and 93 on port 1 after the release of the held packets, and 435 basic frames of the next egress hyperframe with IQ played as zeros |

The throughput, latency and delay-variation figures of the target tests are
printed at the end of each run, so none is available until the playout
buffer assertions are fixed.

Synthesis on ASAP7 at the WC corner, unit by unit. Each pair of figures is
the yosys netlist before buffering (`make -C syn synth-<unit>`) and the same
netlist after OpenROAD's `repair_design` with a fanout limit of 16 and no
wires (`make -C syn timing-<unit>`). Both ran on the RTL of commit `4fbfdc4`,
except `cj_link`, which has only the first synthesis on the RTL of `ef353a6`.
Of the units, only `cj_prs` has been measured again on the merged RTL of
`d67a9c7`.
Area includes the macros. With `repair_timing` added (`TIMING_REPAIR=1`),
`cj_reg` comes to -22 ps on 9 endpoints, and `cj_sch`, repaired on its worst
path only, to -321 ps on 1,068 endpoints. The failing paths and their causes
are listed in `doc/implementation.rst`.

| Unit | Cells | Area (um2) | Macros | Worst setup slack at 1739 ps | Failing endpoints |
|---|---|---|---|---|---|
| `cj_link` (four in the block) | 652,172 / not run | 152,601 / not run | 16 `fakeram7_2048x39`, 36 `fakeregfile_128x64`, 4 `fakeregfile_64x64` | -9,711 ps / not run | 34,193 / not run |
| `cj_sch` | 222,878 / 246,884 | 30,157 / 33,299 | 2 `fakeregfile_128x64` | -2,641 / -537 ps | 1,120 / 5,007 |
| `cj_prs` | 58,273 / 64,230 | 11,628 / 12,328 | 12 `fakeregfile_128x64` | +99 / +2 ps | 0 / 0 |
| `cj_prs` on `d67a9c7` | 59,001 / 65,018 | 11,715 / 12,422 | 12 `fakeregfile_128x64` | +63 / -64 ps | 0 / 22 |
| `cj_reg` | 212,583 / 244,028 | 32,395 / 36,173 | 16 `fakeregfile_128x64` | -85,275 / -168 ps | 1,031 / 48 |

## Known issues

| Item | Reason |
|---|---|
| target measurements | the throughput, delay-variation and latency tests are not written |
| tests not written | failover under full load, a container table change under load, VSD over 1500 bytes per hyperframe; a burst after 40 us of delay and packets at the window edges run only in the playout unit testbench |
| target measurements | the throughput, delay-variation and latency tests are written, but none of them runs to its end on today's design (see `dv/known_issues.txt`) |
| tests not written | failover under full load, a container table change under load, a late packet at the window edge |
| coverage target | not built, so CI does not run it |
| `make formal` | the two page-allocator proofs time out (undecided) and the queue proof is bounded at 10 cycles; receive FIFO and playout window proofs are not written; not in CI (`doc/formal.rst`) |
| timing and area | after buffering, `cj_prs` on the merged RTL misses 575 MHz by 64 ps on its receive CRC, `cj_sch` by 537 ps from the engine's `back_valid` through up to 66 cells, and `cj_reg` by up to 168 ps in the four commit units and 83 ps on the `pob_fev_valid` feedthrough; `cj_link` has no figure after buffering; whole-top synthesis ran out of memory, so it is run unit by unit; `make pnr` has not been run |
| flop arrays | arrays of 4,096 bits or less stay flops |
| design review finding 19 | placing phases so that links on one port leave a common gap for long control frames is not done |
| RAM rule | the subchannel map (7 Kbit per link), the gather's container table (3.6 Kbit), the packetizer's sequence tables and the register unit's scalar banks (8 Kbit) are flops, not RAM |
| playout writer rate | a 311-byte packet takes about 68 cycles against a budget of 40, and an AxC read takes one word more than the budget assumes |
| slow C&M reassembly | the window has `floor((4096 - L)/P_cm)` places, so at large `P_cm` a third short frame under reordering still drops the frame in progress (design review 27); the SCM_SEGS refusal by places is specified but its check belongs to the register unit |
| playout writer rate | a packet of more than about 200 slots (N_c below about 10 bits at 256-byte payloads) cannot keep up with a port, because the writer sets at most four slots per cycle |
| slow C&M reassembly | segments of a third frame, or 32 or more numbers ahead, drop the frame in progress at once |
| receive FIFO | a last beat with `tkeep` all zero would be stored as a word of no bytes and misalign the next frame; the interface requires contiguous `tkeep` from lane 0, but this is not checked |
| egress pull | a framer that pulls faster than the link rate gets counted underruns, not a faster stream |
| surviving mutants | nine rows of `dv/mutants/mutants.tsv` survive every test run against them (`dv/mutants/survivors.tsv`); each needs a new test, and `make mutants` reports them without failing; two more are waived with reasons in `dv/mutants/waived.tsv` |
| elaboration | Yosys warns about loop and function variables inside reset blocks of several units; the check itself passes |
