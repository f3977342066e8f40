# Cheongju-RoE

Cheongju-RoE is a four-link, structure-aware CPRI-over-Ethernet mapper and
demapper. Each link's basic-frame word stream is split into AxC, slow C&M,
VSD, Ctrl_AxC and fast C&M flows, carried as RoE packets over two 64-bit
AXI4-Stream Ethernet ports, and rebuilt bit-exact at the far end with a fixed
programmed delay out of a 64 KB playout buffer per link.

```
            framer ingress x4                         framer egress x4
                  |                                          ^
   +--------------v--------------+          +----------------+---------------+
   | cj_trk -> cj_cwd -> cj_hdlc_ing        | cj_bld <- cj_axc_scatter        |
   |    |          \-> VSD, Ctrl_AxC        |    ^  \<- cj_hdlc_egr           |
   |    v                  |               |    |          cj_fcm_egr -> fco |
   | cj_axc_gather -> cj_pkt <- cj_fcm_ing  | cj_pob (64 KB playout)          |
   +------------------|--------------------+----^---------------------------+
                      v            cj_link x4    |
               +-------------+            +-------------+
               |   cj_sch    |            |   cj_prs    |
               +--+-------+--+            +--+-------+--+
                  |       |                  ^       ^
               port 0   port 1            port 0   port 1
               AXIS TX                    AXIS RX
                 cj_reg: APB, banks and commit, counters, irq
```

## Layout

| Path | Content |
|---|---|
| `rtl/` | Verilog-2005 RTL, one module per file, `cj_roe_top.f` file list |
| `rtl/include/` | `cj_defs.vh` constants, `cj_regmap.vh` register map |
| `dv/` | testbench, bound assertions (`dv/sva/`), unit benches (`dv/unit/`), test lists |
| `doc/` | architecture, interface specification, register map, design review |
| `sw/` | C register header |
| `syn/` | elaboration script and synthesis setup |
| `model/` | Murphi models of the playout ordering |

## Use

The test command is `make lint elab test`. CI runs `.ci/run`, which installs
what it needs and then runs that command.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole top level |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | builds and runs the unit and top-level benches listed in `dv/tests.txt` |
| `make model` | runs the Murphi models (outside CI) |

## Features

Status is given in the known-issues list below.

## Measured results

No figure has been measured yet.

## Known issues

| Item | Reason |
|---|---|
| coverage, formal and mutant targets | not built yet; they join CI once every unit runs at the top level |
| `make synth` and `make pnr` | not run yet |
