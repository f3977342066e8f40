Implementation
==============

The block is built with the stock OpenROAD flow on ASAP7. One core clock
``clk`` runs at 575 MHz (1739 ps) and the APB clock ``pclk`` at 100 MHz
(10000 ps). The flow setup lives in ``syn/``, and every output goes to
``build/syn/<unit>/``.

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``syn/config.mk``
     - flow settings for the top level or any unit (``CJ_TOP``)
   * - ``syn/constraint.sdc``
     - clocks, port delays and exceptions, shared by every unit
   * - ``syn/sta_wc.tcl``
     - OpenSTA run on the synthesized netlist at the WC corner
   * - ``syn/timing_wc.tcl``
     - OpenROAD buffering pass and WC timing on the synthesized netlist
   * - ``syn/layout_summary.tcl``
     - summary of a finished layout, with WC and BC timing of the routed design
   * - ``syn/Makefile``
     - ``synth``, ``timing`` and ``pnr`` targets
   * - ``syn/models/``
     - simulation models of the four macros, for netlist simulation
   * - ``syn/elab.ys``
     - elaboration check run by ``make elab``

RAM macros
----------

``cj_ram_sp`` and ``cj_ram_dp`` keep their behavioural models for simulation.
With ``CJ_SYNTH_MACROS`` defined (``config.mk`` defines it), every array over
4,096 bits is built from the platform's fakeram macros, and smaller arrays stay
in flops. The wrappers tile macros by depth and width. The read word is chosen
by the registered upper address bits, and the last read word is held in flops
because the macro output is not specified on cycles without a read. Both rules
keep the port behaviour of the behavioural model exactly. The tiling, read
mux and hold sit in ``cj_ram_tile``, which all three wrappers share.
``cj_ram_dp`` and the byte-mask wrapper ``cj_ram_dpm`` differ only in the bit
mask they give it. ``cj_ram_sp`` sets its ``ONE_PORT`` parameter, which
selects the one-port fakeram (``fakeram7_2048x39`` for 2048 words or more,
``fakeram_256x64`` otherwise) and drives each macro with the write address
when writing and the read address otherwise.

``make ram-macros`` elaborates ``cj_ram_sp`` with ``CJ_SYNTH_MACROS`` at the
two sizes the design uses and fails unless the TX buffer shape (4096 x 128)
takes 8 ``fakeram7_2048x39`` and a playout ring bank (4096 x 64) takes 4,
with no other macro. These are the counts of the table below. The one-port
wrapper's own tiling before it moved into ``cj_ram_tile`` (commit
``c01ccaf``) gave the same macros at those two sizes and at 512 x 128 and
256 x 64, which take 4 and 1 ``fakeram_256x64``. The new tiling keeps one
more flop, the lane select of the read mux, which has a constant input and
no lanes to choose.

The two benches that instantiate ``cj_ram_sp`` (``tb_pkt`` and ``tb_pob``)
can also run on the macro tiling. With ``CJ_VERILATOR_FLAGS`` set to
``-DCJ_SYNTH_MACROS``, ``rtl/cj_ram_tile.v`` and the four files of
``syn/models/`` (named one by one, because the runner does not expand
wildcards), every RAM wrapper in them takes its macros, and ``unit_pkt`` and
the eight ``unit_pob`` tests of ``dv/tests.txt`` pass that way.

A one-write one-read array maps only to a one-read one-write register file
(fakeregfile), never to a pair of one-port macros, because a write-priority
rule between two macros would change what a colliding read returns. Every
such array in the design fits ``fakeregfile_128x64`` or ``fakeregfile_64x64``.
Narrow arrays are packed several words to a macro word and written through
the macro's bit mask, so the 3-bit playout valid table takes 16 macros per link
instead of 256. We assume that the register file returns the old word when one
address is read and written in the same cycle, as the behavioural model does.

.. list-table::
   :header-rows: 1

   * - Array
     - Shape (words x bits)
     - Count
     - Macro
     - Macros each
   * - ``cj_pkt_buf`` ``u_ram``
     - 4096 x 128
     - 4
     - ``fakeram7_2048x39``, 4 wide, 2 deep
     - 8
   * - ``cj_pob`` ``u_ring_ram``
     - 4096 x 64
     - 8
     - ``fakeram7_2048x39``, 2 wide, 2 deep
     - 4
   * - ``cj_pob`` ``u_val_ram``, four banks by slot
     - 4 x 8192 x 3
     - 4
     - ``fakeregfile_128x64``, 16 words a row
     - 16
   * - ``cj_reg_fcnt`` ``u_ram``
     - 4096 x 32
     - 1
     - ``fakeregfile_128x64``, 2 words a row
     - 16
   * - ``cj_fcm_ing``, ``cj_pob_stage``, ``cj_prs_rxq`` RAMs
     - 512 x 64
     - 10
     - ``fakeregfile_128x64``
     - 4
   * - ``cj_pkt_ftab`` ``u_ram``
     - 1024 x 32
     - 4
     - ``fakeregfile_128x64``, 2 words a row
     - 4
   * - ``cj_cwd`` ``u_map``, ``u_map_rb``
     - 512 x 14
     - 8
     - ``fakeregfile_128x64``, 4 words a row
     - 1
   * - ``cj_axg_cfg`` ``u_mask``, ``cj_sch`` ``u_rate_ram``
     - 512 x 32
     - 5
     - ``fakeregfile_128x64``, 2 words a row
     - 2
   * - ``cj_hdlc_tx_ring`` ring banks (``cj_ram_dpm``)
     - 1024 x 64, byte enables
     - 8
     - ``fakeregfile_128x64``, byte enables through the bit mask
     - 8
   * - ``cj_fcm_egr``, ``cj_hdlc_rx_seg`` RAMs
     - 256 x 64
     - 8
     - ``fakeregfile_128x64``
     - 2
   * - ``cj_pkt_wr`` ``u_state``
     - 64 x 236
     - 4
     - ``fakeregfile_64x64``, 4 wide
     - 4
   * - ``cj_reg_cmt_scan`` ``u_snoop``
     - 128 x 41
     - 4
     - ``fakeregfile_128x64``
     - 1
   * - ``cj_bld`` slot RAMs
     - 128 x 64
     - 8
     - ``fakeregfile_128x64``
     - 1
   * - ``cj_prs_flow`` ``u_high``
     - 256 x 31
     - 1
     - ``fakeregfile_128x64``, 2 words a row
     - 1
   * - ``cj_prs`` and ``cj_prs_cls`` receive maps
     - 512 x 9
     - 3
     - ``fakeregfile_128x64``, 4 words a row
     - 1


The slow C&M transmit ring is two banks of even and odd 64-bit words. A word
of input lands at any byte address, so it spans two neighbouring words, one
in each bank, and both parts are written in the same cycle through the byte
enables. This keeps one input word per cycle without a read-modify-write.

In all, the table adds up to 64 ``fakeram7_2048x39``, 250
``fakeregfile_128x64`` and 16 ``fakeregfile_64x64``. The remaining arrays
(page lists, container tables and small queues) stay in flops.

The subchannel map is kept twice in ``cj_cwd`` because a lookup and a
pending-bank readback can come in the same cycle and the register file has one
read port. The commit snoop table merges each table word into its entry by a
read-modify-write. Some arrays stay in flops although their units read them
one entry at a time elsewhere, because another reader takes many entries in
one cycle:

- the scalar banks in ``cj_reg`` (4,096 bits each), read whole by every link;
- the flow field copies in ``cj_pkt_ftab`` (sequence starts 2,232 bits), all
  loaded into the writer on a bank change;
- the container table in ``cj_axg_cfg`` (6,272 bits with its derived
  fields), because the fields of every container feed the gather at once;
- the builder copy of the subchannel map (``cj_bld_pf``, two 3,584-bit
  arrays), because both banks are read in one cycle during a commit.

Size parameters
---------------

Every count that sets the size of a unit is a parameter whose default is the
full size, so the block is always built and simulated at full size. Smaller
values are meant for synthesis and layout of a unit at reduced size. The ports
of a unit keep their full widths at every size. Where a parent passes the
value, it takes it from the include files: ``cj_roe_top`` passes ``CJ_LINKS``
to ``cj_reg``, and ``cj_link`` passes ``CJ_BLD_SLOT_W`` to ``cj_bld``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameter
     - Default
     - Sizes
   * - ``cj_axc_gather``, ``cj_axc_scatter``
     - ``AXC_N``
     - 32
     - container tables and accumulators of the gather, container copy of the
       scatter
   * - ``cj_pkt``
     - ``PAGES``
     - 256
     - TX buffer RAM, page chain and free list
   * - ``cj_pob``
     - ``FLOW_AW``, ``SLOT_AW``, ``RING_AW``
     - 5, 10, 13
     - validity table (flows and slots per flow) and ring RAM
   * - ``cj_prs_rxq``
     - ``FIFO_AW``, ``DESC_AW``
     - 9, 6
     - receive FIFO and its frame descriptors
   * - ``cj_hdlc_egr``
     - ``RING_AW``, ``SEG_AW``
     - 14, 5
     - slow C&M reassembly ring and sequence window
   * - ``cj_sch_queue``
     - ``FLOWS``
     - 36
     - flow queues of one link
   * - ``cj_bld``
     - ``SLOT_W``
     - 2 (four slots)
     - frame slot RAMs, slot state and job queue
   * - ``cj_reg``
     - ``LINKS``
     - 4
     - scalar banks, commit units, link counters and flow counter RAM

``SLOT_W`` of ``cj_bld`` can be 1 to 3. A single slot would stall the
generator, because a beat that straddles two basic frames needs the next slot
ready. The slot tag stays four bits wide, so at least one bit is left to tell
a reused slot from its previous frame.

In ``cj_reg`` every link at or above ``LINKS`` reads its scalar words as zero
and drops scalar writes, and a commit of such a link is answered at once and
changes nothing. The flow counter RAM keeps ``ceil(log2(36 * LINKS))`` flow
index bits. Events of flows past the RAM are not counted and their counters
read as zero, so they never alias onto a kept flow.

Only the full size has been simulated. At reduced size we ran Verilator
``-Wall`` lint and slang on ``cj_reg`` with ``LINKS`` 1 and 3 and on
``cj_bld`` with ``SLOT_W`` 1 and 3. Slang reported nothing. Verilator reported
only unused bits of ``cj_reg`` at ``LINKS`` below 4 (``sch_gap_bad`` and
``cm_go`` of the missing links, and the upper bits of the counter clearing
address), which are expected there. Neither unit has been synthesized at
reduced size.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - ``clk``
     - 1739 ps, setup uncertainty 50 ps, hold uncertainty 10 ps
   * - ``pclk``
     - 10000 ps, setup uncertainty 100 ps, hold uncertainty 10 ps
   * - ``clk`` and ``pclk``
     - asynchronous clock groups
   * - input delay
     - maximum 30 % of the period, minimum 40 ps
   * - output delay
     - maximum 30 % of the period, minimum -20 ps
   * - APB ports
     - timed on ``pclk``, every other port on ``clk``
   * - ``rst_n``, ``presetn`` at the top level
     - false path, port delays as above

The two reset ports at the top level only clear the ``cj_rst_sync`` pipes,
which release reset on their own clock. They still carry port delays, so every
port other than a clock has both a minimum and a maximum delay, and
``timing_wc.tcl`` reports any port of a unit that lacks one. It found none in
``cj_prs``, ``cj_sch`` and ``cj_reg``. For the top level, we read the SDC
against a netlist of the ``cj_roe_top`` ports alone in OpenSTA, and all 1,283
ports other than ``clk`` and ``pclk`` got both delays. When a unit is
built alone, its reset ports come from those pipes and are timed like data
inputs. The APB side meets
the core only through the register block's synchronizers, which is why the
clocks are asynchronous. Recovery and removal checks are left out of the
synthesis timing because reset nets are not buffered before placement.

Running
-------

.. code-block:: sh

   export FLOW_HOME=<OpenROAD-flow-scripts>/flow
   make synth                        # every unit in SYNTH_UNITS
   make -C syn synth-cj_link         # one unit
   make -C syn synth SYNTH_UNITS=cj_roe_top
   make timing                       # every unit in TIMING_UNITS, after buffering
   make -C syn timing-cj_prs         # one unit
   make pnr                          # every unit in PNR_UNITS, to finish
   make -C syn layout-summary-cj_prs # summary of a finished layout

``NUM_CORES`` defaults to 4. The flow's synthesis recipe runs twice under a
parallel make, so the flow itself is always called with ``-j1``, while the
units can be built in parallel (``make -C syn -j3 synth``).

The whole top level does not fit in synthesis on a 24 GB machine (yosys
passed 20 GB in its technology mapping and was stopped), so ``make synth``
builds the four large units one by one: ``cj_link`` (once, for one of the four
links), ``cj_sch``, ``cj_prs`` and ``cj_reg``. The top level adds only the two
reset synchronizers to four links and the three shared units. ``make pnr``
uses the same units, from the same ``config.mk`` and ``constraint.sdc``.

Timing after buffering
----------------------

The netlist out of yosys has no buffer trees, so a table address bit or a
stage valid can drive hundreds of pins through one small gate. ``make -C syn
timing-<unit>`` repairs those nets before timing is read. It takes the netlist
of the last ``synth-<unit>`` as it stands and does not rebuild it. It is not
part of CI.

The stock floorplan step of the flow version we use does not do this job. It
runs ``repair_timing`` with only unbuffering, sizing and swap moves, and
``repair_design`` comes only after global placement. ``timing_wc.tcl`` runs
its own pass in OpenROAD instead:

* The WC libraries, the technology, cell and macro LEFs and the netlist are
  read with ``constraint.sdc``.
* A floorplan is made at 40 % utilization, with the flow's don't-use cells.
* ``repair_design -pre_placement`` inserts buffers for slew, capacitance and
  a fanout limit of 16.
* WC setup timing at 1739 ps is read from the repaired netlist.

Nothing is placed, so wires carry no parasitics and every net is timed on its
pin loads. No buffer is put right at a port, because the flow does that
with ``buffer_ports`` only at global placement. The fanout limit stands in for the wire load of a high-fanout net.
Clocks are ideal, and recovery and removal checks stay off as in
``sta_wc.tcl``. The figures are therefore optimistic for long wires and
pessimistic for paths that sizing alone would fix.

``repair_timing`` can follow with ``TIMING_REPAIR=1`` (on
``TIMING_TNS_PERCENT`` of the failing endpoints). It is off by default because
on ``cj_sch`` it had not finished its first pass over 5,007 failing endpoints
after ten minutes, and it was stopped.

Each unit gets these files in ``build/syn/<unit>/``:

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``timing_summary.rpt``
     - RTL revision, cells, area, macros, WNS per clock, TNS, failing endpoints,
       ports without both port delays, ten worst paths
   * - ``timing_failing.rpt``
     - every failing endpoint, counted in groups by start register and end
       module, with the cause of the worst path of each group
   * - ``timing_paths.rpt``
     - the ten worst paths in full, with fanout, capacitance and slew
   * - ``timing_check_setup.rpt``
     - ``check_setup`` findings, empty when the constraints are complete
   * - ``timing_drv.rpt``
     - remaining slew, capacitance and fanout violators
   * - ``timing_constraints.sdc``
     - the constraints as OpenSTA holds them
   * - ``timing_wc.odb``
     - the repaired design

The worst paths are listed once per pair of start and end instance, with bus
bits folded and every output port counted as one end. Each gets one cause,
taken in this order:

.. list-table::
   :header-rows: 1

   * - Cause
     - Rule
   * - unbuffered net
     - a net on the path still drives more than 16 inputs
   * - port to port
     - the path runs from an input port to an output port, with 40 % of the
       period left
   * - input port delay
     - the path starts at a port, with 30 % of the period already spent
   * - output port delay
     - the path ends at a port, with 30 % of the period reserved
   * - RAM clock-to-output
     - the path starts at a macro, whose output comes 218 ps after the clock
   * - logic depth
     - any other path

The summary also gives the number of cells on each path, the widest fanout on
it and its launch delay (clock-to-output, or the input delay of a port).

Results
-------

Every figure is at the WC corner (SS, 0.63 V, 100 C) with ideal clocks, and
every area includes the macros. Each figure names the target that measured it
and the RTL it ran on, given as the last commit that changed ``rtl/``.

Before buffering
~~~~~~~~~~~~~~~~

The first synthesis ran ``make -C syn -j3 synth`` with ``NUM_CORES=4`` on the
RTL of commit ``ef353a6`` with the macro wrappers added. Synthesis of
``cj_link`` took 38 minutes and 6.2 GB, and each shared unit took about 11
minutes. Timing is OpenSTA on the synthesized netlist, with no wires and no
buffering. We ran ``make -C syn synth-<unit>`` again with ``NUM_CORES=2`` on
the RTL of ``4fbfdc4`` for ``cj_prs``, ``cj_sch`` and ``cj_reg``, and got the
same cells, area, slack and failing endpoints to the last digit. After the
later RTL changes, only ``cj_prs`` was run again, on the RTL of
``d67a9c7``. ``make -C syn timing-cj_reg`` then ran on the RTL of ``30e6f44``
with ``NUM_CORES=2`` on a machine shared by eight builds. Its synthesis took 58
minutes at a peak of 706 MB, and the whole target 76 minutes at 858 MB. The
only path that fails before buffering is still the ``init_done`` fanout into
the flow counter RAM.

.. list-table::
   :header-rows: 1

   * - Unit (``make -C syn synth-<unit>``)
     - RTL
     - Instances in the top level
     - Cells
     - Area (um2)
     - Macros
     - WC setup WNS (ps)
     - Failing endpoints
   * - ``cj_link``
     - ``ef353a6``
     - 4
     - 652,172
     - 152,601
     - 16 ``fakeram7_2048x39``, 36 ``fakeregfile_128x64``, 4 ``fakeregfile_64x64``
     - -9,711
     - 34,193
   * - ``cj_sch``
     - ``ef353a6``, ``4fbfdc4``
     - 1
     - 222,878
     - 30,157
     - 2 ``fakeregfile_128x64``
     - -2,641
     - 1,120
   * - ``cj_prs``
     - ``ef353a6``, ``4fbfdc4``
     - 1
     - 58,273
     - 11,628
     - 12 ``fakeregfile_128x64``
     - +99
     - 0
   * - ``cj_prs``
     - ``d67a9c7``
     - 1
     - 59,001
     - 11,715
     - 12 ``fakeregfile_128x64``
     - +63
     - 0
   * - ``cj_prs``
     - ``5379be4``
     - 1
     - 58,791
     - 11,691
     - 12 ``fakeregfile_128x64``
     - -101
     - 72
   * - ``cj_prs``
     - ``bc8d84b``
     - 1
     - 94,985
     - 16,820
     - 12 ``fakeregfile_128x64``
     - -139
     - 72
   * - ``cj_reg``
     - ``ef353a6``, ``4fbfdc4``
     - 1
     - 212,583
     - 32,395
     - 16 ``fakeregfile_128x64``
     - -85,275 (``pclk`` +6,583)
     - 1,031
   * - ``cj_reg``
     - ``30e6f44``
     - 1
     - 130,534
     - 22,619
     - 20 ``fakeregfile_128x64``
     - -85,285 (``pclk`` +6,505)
     - 1,024
   * - ``cj_reg``
     - ``ad8a755``
     - 1
     - 130,528
     - 22,674
     - 20 ``fakeregfile_128x64``
     - -83,822 (``pclk`` +6,505)
     - 1,024
   * - whole block (sum)
     -
     -
     - about 3.10 million
     - about 684,600
     - 64, 174 and 16
     -
     -

The largest parts of ``cj_link`` were ``u_hdlc_egr`` (190,718 cells, 25,775
um2, mostly its 32 transmit lanes of 512 x 8 bits in flops), ``u_pob`` (36,655
um2, mostly macros) and ``u_pkt.u_buf`` (27,910 um2, macros). In ``cj_sch``
the four ``cj_sch_queue`` instances take 45,000 cells each, and in ``cj_reg``
the four ``cj_reg_commit`` instances take 25,500 cells each.

The slow C&M transmit ring has since moved into two ``cj_ram_dpm`` banks.
Synthesized alone from the same config and SDC, ``cj_hdlc_egr`` took 13,559
cells and 2,871 um2 (four ``fakeregfile_128x64``) with the 4 KB ring and a
line queue of four frames, and its worst setup slack at the slow corner after
synthesis was +65.0 ps with no failing endpoint. The cj_link figures above
predate the change. With the 16 KB ring and the 32-frame line queue,
``make -C syn synth-cj_hdlc_egr SYNTH_UNITS=cj_hdlc_egr`` on the RTL of
``cdb70ec`` gives 22,753 cells and 7,374.7 um2 with 16
``fakeregfile_128x64``. Before buffering it misses by 1,388.7 ps on 272
endpoints, all from the write address register ``wr_addr`` into ring macro
pins (the worst is ``wr_addr[2]`` to a write enable), and every other path
keeps at least +124 ps (``wc_worst_paths.rpt``). The discard map and egress stop of ``cj_hdlc_egr``
and the slow C&M map sweep of ``cj_reg_commit`` (a 512 x 11 ``cj_ram_dp``)
came after that run and have not been synthesized. The
per-module figures are in ``build/syn/<unit>/unit_area.rpt``.

Most of the negative slack before buffering comes from nets with no buffer
tree. A table write address or data bit from a port or a single flop reaches
hundreds of flop enables or macro mask and data pins through one small gate,
and the slew alone costs several nanoseconds. These are the worst paths of the
first synthesis, before buffering:

.. list-table::
   :header-rows: 1

   * - Slack (ps)
     - Start
     - End
     - Cause
   * - -85,275
     - ``cj_reg`` ``init_done``
     - ``u_fcnt`` ``u_ram`` macro ``wmask_in``
     - fanout of the lane select over 16 macros
   * - -9,711
     - ``cj_link`` port ``reg_tbl_addr[0]``
     - ``u_pkt.u_ftab`` ``u_ram`` macro ``wmask_in``
     - fanout of the packed-word lane select
   * - -7,129
     - ``cj_link`` port ``reg_tbl_addr[0]``
     - ``u_axc_gather.u_cfg`` ``u_mask`` macro ``wmask_in``
     - fanout of the lane select
   * - -6,802
     - ``u_pob/u_rd`` ``rd_vwr_en``
     - ``u_pob`` ``u_val_ram`` macro ``wdata_in``
     - one bit feeds 256 macro data pins
   * - -3,959
     - ``cj_link`` port ``reg_tbl_addr[0]``
     - ``u_axc_scatter`` ``axs_first``, ``axs_en_b0``
     - table address decoded into wide enable banks
   * - -3,658
     - ``cj_link`` port ``reg_tbl_addr[0]``
     - ``u_axc_gather.u_cfg`` ``axg_cfg_en``, ``axg_cfg_first``, ``axg_cfg_m3``, ``axg_nst``, ``axg_klog2``
     - table address decoded into wide enable banks
   * - -442
     - ``cj_sch`` port ``reg_tbl_addr[3]``
     - ``u_guard`` ``wait_cfg``
     - table address decode, port fanout of 70
   * - -363
     - ``g_eng[0].u_eng`` ``back_valid``
     - ``u_guard`` ``wait_cnt``, ``g_queue[1].u_queue`` ``u_next_ram`` read data, ``g_queue[3].u_queue`` ``nonempty``
     - engine handshake into the guard and queue update in one cycle
   * - -244
     - ``g_eng[0].u_eng`` ``back_valid``
     - ``g_eng[0].u_eng`` ``front_len``, ``back_len``, ``back_fcs``
     - engine pipeline advance
   * - -43
     - ``cj_reg`` port ``pob_fev_valid[1]``
     - ``cj_reg`` port ``reg_pkt_fev_ready[0]``
     - combinational port to port path, 40 % of the period left

After buffering
~~~~~~~~~~~~~~~

We ran ``make -C syn timing-<unit>`` on the netlists of the ``4fbfdc4``
synthesis above, with the default settings (fanout limit 16, no
``repair_timing``). Cells and area are those of the repaired netlist. Each
unit took between 5 and 15 minutes on a shared machine.

.. list-table::
   :header-rows: 1

   * - Unit (``make -C syn timing-<unit>``)
     - RTL
     - Cells
     - Area (um2)
     - Macros
     - WC setup WNS (ps)
     - TNS (ps)
     - Failing endpoints
   * - ``cj_prs``
     - ``4fbfdc4``
     - 64,230
     - 12,328
     - 12 ``fakeregfile_128x64``
     - +2
     - 0
     - 0
   * - ``cj_sch``
     - ``4fbfdc4``
     - 246,884
     - 33,299
     - 2 ``fakeregfile_128x64``
     - -537
     - -343,717
     - 5,007
   * - ``cj_reg``
     - ``4fbfdc4``
     - 244,028
     - 36,173
     - 16 ``fakeregfile_128x64``
     - -168 (``pclk`` +6,557)
     - -3,376
     - 48
   * - ``cj_prs``
     - ``d67a9c7``
     - 65,018
     - 12,422
     - 12 ``fakeregfile_128x64``
     - -64
     - -878
     - 22
   * - ``cj_sch`` with ``TIMING_REPAIR=1 TIMING_TNS_PERCENT=0``
     - ``4fbfdc4``
     - 247,008
     - 33,315
     - 2 ``fakeregfile_128x64``
     - -321
     - -131,316
     - 1,068
   * - ``cj_reg`` with ``TIMING_REPAIR=1``
     - ``4fbfdc4``
     - 244,064
     - 36,180
     - 16 ``fakeregfile_128x64``
     - -22 (``pclk`` +6,557)
     - -131
     - 9
   * - ``cj_prs``
     - ``5379be4``
     - 64,911
     - 12,400
     - 12 ``fakeregfile_128x64``
     - -85
     - -1,209
     - 34
   * - ``cj_reg``
     - ``30e6f44``
     - 153,858
     - 25,319
     - 20 ``fakeregfile_128x64``
     - -98 (``pclk`` +6,495)
     - -1,933
     - 37
   * - ``cj_reg``
     - ``ad8a755``
     - 153,749
     - 25,370
     - 20 ``fakeregfile_128x64``
     - +381 (``pclk`` +6,495)
     - 0
     - 0
   * - ``cj_sch``
     - ``753f354``
     - 379,841
     - 51,403
     - 2 ``fakeregfile_128x64``
     - -714
     - -464,568
     - 5,566
   * - ``cj_link``
     - ``ad8a755``
     - 491,776
     - 132,955
     - 16 ``fakeram7_2048x39``, 44 ``fakeregfile_128x64``, 4 ``fakeregfile_64x64``
     - -293
     - -420,822
     - 8,832
   * - ``cj_prs``
     - ``bc8d84b``
     - 104,564
     - 17,977
     - 12 ``fakeregfile_128x64``
     - +361
     - 0
     - 0

Buffering adds 10 to 15 % to the cells and 6 to 12 % to the area of each
unit, and it removes every fanout path of these three units. The ``init_done`` path in ``cj_reg``
goes from -85,275 ps to positive slack, and the ``reg_tbl_addr`` path into the
``cj_sch`` rate RAM goes from -2,641 ps to positive slack. What remains is
logic depth, and two port feedthroughs. Buffer stages lengthen the deep paths,
so ``cj_sch`` now fails on more endpoints than before buffering, and
``cj_prs`` keeps only 2 ps. The only slew, capacitance or fanout violations
left are on nine input ports of ``cj_prs`` (``reg_tbl_wdata[0]`` to ``[8]``,
430 ps against a limit of 320 ps), and no path from them fails.

On ``cj_reg``, ``repair_timing`` over all 48 failing endpoints added little to
the run (7.4 minutes to the repaired design, against 7.1 without it). It sized up 107 cells, cloned 36 and swapped pins on 56. Three
of the four commit units then meet timing, ``g_cmt[3]`` misses by 5.5 ps on
one endpoint, and the eight feedthrough endpoints stay at up to -22 ps.

On ``cj_sch``, ``repair_timing`` on the worst path alone (``TIMING_TNS_PERCENT=0``)
took the run to 17 minutes, against 6.5 without it. It sized up 237 cells, cloned 124 and swapped pins on
46, which brought the worst slack to -321 ps and the failing endpoints to
1,068. Every one of the ten worst paths still starts at ``back_valid`` of
engine 0, through 56 to 67 cells.

Failing paths after buffering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every failing endpoint of the default runs falls in one of these groups
(start register, end module). Cells are counted along the worst path of the group
and include the inserted buffers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Endpoints
     - Start
     - End
     - Cause
   * - ``cj_prs`` (``d67a9c7``)
     - -64
     - 22
     - ``in_sof_s1`` of ``g_port[0].u_rxq`` and ``g_port[1].u_rxq``
     - the same ``u_rxq``, worst at the CRC register ``crc_q``
     - logic depth, 38 cells
   * - ``cj_prs`` (``5379be4``)
     - -85
     - 34
     - ``in_sof_s1`` of ``g_port[0].u_rxq`` and ``g_port[1].u_rxq``
     - the same ``u_rxq``, worst at the CRC register ``crc_q``
     - logic depth, 38 cells
   * - ``cj_sch``
     - -537
     - 272
     - ``g_eng[0].u_eng`` ``back_valid``
     - ``u_guard``, such as ``wait_cnt`` and ``held``
     - logic depth, 66 cells
   * - ``cj_sch``
     - -527
     - 3,002
     - ``g_eng[0].u_eng`` ``back_valid``
     - ``u_next_ram`` of the four ``g_queue`` instances
     - logic depth, 58 to 61 cells
   * - ``cj_sch``
     - -479
     - 144
     - ``g_eng[0].u_eng`` ``back_valid``
     - ``g_eng[0].u_eng`` and ``g_eng[1].u_eng``, such as ``front_len`` and ``back_fcs``
     - logic depth, 63 cells
   * - ``cj_sch``
     - -429
     - 192
     - ``g_eng[0].u_eng`` ``back_valid``
     - the four ``g_queue`` instances, such as ``nonempty`` and ``charge_len_q``
     - logic depth, 57 to 60 cells
   * - ``cj_sch``
     - -253
     - 28
     - port ``reg_gcfg``
     - ``u_guard``
     - input port delay and 37 cells
   * - ``cj_sch``
     - -83
     - 1,365
     - ``g_eng[0].u_eng`` ``back_valid``
     - ``u_info_ram`` of ``g_queue[0]`` to ``g_queue[2]``
     - logic depth, 51 to 53 cells
   * - ``cj_sch``
     - -15
     - 4
     - ``u_fmt`` ``a_first_s1`` of both engines
     - ``u_fmt`` of the same engine
     - logic depth, 34 cells
   * - ``cj_reg`` (``4fbfdc4``)
     - -168
     - 39
     - ``cm_act_bank`` of each ``g_cmt`` commit unit
     - the same unit, worst at ``lb_lag_sum``
     - logic depth, 45 to 49 cells
   * - ``cj_reg`` (``4fbfdc4``)
     - -83
     - 9
     - ports ``pob_fev_valid``
     - ports ``reg_pkt_fev_ready``, ``reg_pob_fev_ready``, ``reg_prs_fev_ready``
     - port to port, 20 cells
   * - ``cj_reg`` (``30e6f44``)
     - -98
     - 37
     - ``cm_act_bank`` of ``g_cmt[0]`` to ``g_cmt[3]``
     - the same unit, worst at ``seg_acc``, also ``lb_lag_sum`` and ``seg_done``
     - logic depth, 44 to 47 cells

In ``cj_sch`` a single register, the ``back_valid`` stage flag of engine 0,
starts every failing path but the ``reg_gcfg`` and ``u_fmt`` ones. Its
handshake reaches the guard, the queue link RAMs and both engines in the same
cycle. On ``4fbfdc4`` the ``pob_fev_valid`` feedthrough in ``cj_reg`` had no
flop on either side. The flow event sources have since been given two-entry
queues, and on ``30e6f44`` no port path of ``cj_reg`` fails.

Every failing path of ``cj_reg`` on ``30e6f44`` starts at the active bank flag
of a commit unit, which selects the pending and active scalar words, and runs
through the scalar checks or the label arithmetic (``seg_acc`` takes the
pending P_cm). The commit unit now copies the scalar fields it checks into
flops every cycle (commit ``2761486``), so none of these paths starts at the
bank flag any more. Both banks hold still for many cycles before a commit
reads them, so the copy is never stale when it is used.

We ran ``make -C syn timing-cj_reg`` with ``NUM_CORES=2`` on the RTL of
``ad8a755``, which contains ``2761486``. Its synthesis took 22 minutes at a
peak of 708 MB, and the whole target 27 minutes on the shared machine. Before
buffering the only failing path is again the ``init_done`` fanout into the
flow counter RAM (-83,822 ps). After buffering ``cj_reg`` meets timing with
+381 ps and no slew, capacitance or fanout violation. The worst path runs from
the bank select register of the flow counter RAM to ``fc_rd_data`` through 29
cells, and the bank flag paths of the commit units now keep +478 ps or more
(34 cells to ``cfg_lag_max``). On ``4fbfdc4``, ``cj_prs`` meets
timing with 2 ps to spare, from ``u_rxq`` ``in_sof_s1`` to the CRC register
``crc_q`` through 36 cells. On ``d67a9c7`` the same path has 38 cells and
fails by 64 ps, and the ``reg_tbl_wdata`` slew violations are gone. The groups come from
``build/syn/<unit>/timing_failing.rpt``.

``cj_prs`` was measured again on ``5379be4``, after the parser and its
classifiers took the shared table-bus input stage. Synthesis took 15 minutes
at 224 MB and the whole ``timing-cj_prs`` target 26 minutes at 544 MB on the
shared machine. Before buffering the worst path runs from ``u_flow``
``gflow_s2`` into the flow state flops (-101 ps, 72 endpoints), a fanout that
buffering removes. After buffering the only failing group is again the
``u_rxq`` CRC path, now at -85 ps, and no slew, capacitance or fanout
violation is left. No failing path before or after buffering touches the
table bus.

The scheduler figures above come from the RTL before three changes, and
``cj_sch`` has not been synthesized since. It now registers the table bus at
its input and decodes it in the next cycle. A take waits on registered slot
and link state, so ``back_valid`` no longer reaches the queue update and the
guard in one cycle. The queue tails and token buckets moved behind
``cj_ram_dp``, and the port gap check (``cj_sch_gap``) was added.

Scheduler on later RTL
~~~~~~~~~~~~~~~~~~~~~~

We ran ``make -C syn timing-cj_sch`` again on the scheduler of ``30e6f44``,
which has the registered table bus, the queue tails and buckets behind
``cj_ram_dp`` and the first port gap check, but not the configured-size
charge that came after it. The yosys step read the RTL when it started.
``rtl_rev.txt`` names ``c985780`` only because rtl/ had new commits by the
time synthesis ended, 95 minutes later on the shared machine.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Area (um2)
     - Worst setup slack at 1739 ps
     - Failing endpoints
   * - yosys, before buffering
     - 319,141
     - 43,239
     - -4,475 ps
     - 33,653
   * - after ``repair_design``
     - 352,659
     - 47,540
     - -943 ps
     - 28,116

Before buffering every one of the worst paths starts at the registered
table address ``tbl_addr_q``, which now reaches the write masks of the
``u_rate_ram`` macros (-4,475 ps), the container copies of ``u_gap``
(``cont_nc``, ``cont_phase`` and ``cont_en``, -1,510 ps), the maximum wait
copies in ``u_guard`` (-1,419 ps) and the control flow enables of ``u_gap``
(-1,390 ps). The cause is the fanout of one decoded address to several
thousand flop enables and macro pins, and ``repair_design`` (33,518 buffers)
removes it.

After buffering the failing endpoints fall into these groups, taken from
``timing_failing.rpt``:

.. list-table::
   :header-rows: 1

   * - Worst slack (ps)
     - Endpoints
     - Start
     - End
     - Cause
   * - -943
     - 8,219
     - port ``trk_bank``
     - ``u_next_ram`` flop arrays of the four ``g_queue`` instances
     - input delay of 522 ps and 63 cells, the bank bit is used unregistered in the queue update
   * - -807
     - 5,788
     - port ``trk_bank``
     - the four ``g_queue`` instances, such as ``head`` and ``head_len``
     - input delay and 58 cells
   * - -793
     - 12,288
     - port ``trk_bank``
     - ``u_info_ram`` of the four ``g_queue`` instances
     - input delay and 59 cells
   * - -795
     - 276
     - ports ``reg_lcfg_b0`` and ``reg_lcfg_b1``
     - ``u_gap`` ``cfg_cmax``
     - input delay, longest frame select and port time multiply in one cycle
   * - -601 to -288
     - 874
     - port ``trk_bank`` or ``reg_gcfg``
     - ``u_gap``, ``u_guard``, ``u_pick``, both engines and output ports
     - input delay and 37 to 53 cells
   * - -457 to -171
     - 69
     - ``g_eng[0].u_eng`` ``back_valid``
     - ``u_next_ram`` and both engines
     - logic depth, 54 to 62 cells
   * - -370 to -30
     - 554
     - ``u_gap`` ``period_c1``, ``bank_s1``, ``has_c1``, ``work_s5``
     - ``u_gap``
     - logic depth, 42 to 54 cells, the port sums and run accumulation of the gap check
   * - -83 and -22
     - 48
     - ``sch_link_port``, ``u_fmt`` ``a_first_s1``
     - ``u_guard``, ``u_fmt``
     - logic depth

The configured-size change registers the longest frame before its port time
multiply, which takes the ``reg_lcfg`` to ``cfg_cmax`` group apart, but it
was not in this netlist and has not been measured.

Since that run the scheduler takes its port inputs through flops before they
reach the queue updates or any arithmetic:

- ``trk_bank``, PORT_RATE and BF_CYCLES are registered at the input of
  ``cj_sch``, and every user takes the registered copies;
- ``cj_sch_gap`` copies the scalar fields it uses (ingress enable, primary
  port, N_bf, P_cm, fast C&M burst and the port rate of the primary port)
  into flops before its multipliers and longest-frame selection;
- ``cj_sch_guard`` compares the maximum wait one cycle early, on the next
  wait count, the next table word and the raw ingress bank, so ``hold``
  leaves a flop and an AND gate before the take.

The guard change keeps ``hold`` and ``held`` the same in every cycle. We ran
the old and new guards side by side in Verilator on random inputs (three
seeds of 400,000 cycles, in each about 120,000 flow cycles in which the
maximum wait released a held frame), and their outputs never differed.

``make -C syn timing-cj_sch`` on the RTL of ``753f354``, which has these
input registers and the early wait compare but not the later change that
keeps a close due for 64 cycles when no packet is open, gives 379,841 cells
after buffering (345,004 before), 51,403 um2 and a worst slack of -714 ps
on 5,566 endpoints. No path starts at an input port any more. The failing
endpoints fall into three groups, taken from ``timing_failing.rpt``:

.. list-table::
   :header-rows: 1

   * - Worst slack (ps)
     - Endpoints
     - Start
     - End
     - Cause
   * - -714
     - 160
     - ``g_eng[0].u_eng`` ``back_valid``
     - ``u_guard`` ``waited_q`` of every control flow
     - logic depth, 60 to 66 cells; the early wait compare now sits behind the queue head and count updates
   * - -518 to -45
     - 4,414
     - ``g_eng[0].u_eng`` ``back_valid``
     - ``u_next_ram`` and head state of the four ``g_queue`` instances, both engines
     - logic depth, 46 to 58 cells
   * - -504 to -33
     - 992
     - ``u_gap`` stage flops (``len_c1``, ``has_c1``, ``work_s5``, ``bank_s1`` to ``bank_s4``, ``check_link``)
     - ``u_gap``
     - logic depth, 42 to 57 cells, the port sums and run accumulation of the gap check
   * - -88 to -56
     - 25
     - ``sch_link_port``, ``sch_shed``, ``bf_cycles_q``
     - ``u_guard``, ``u_gap``
     - logic depth, 43 to 44 cells

This is the third timing run of the scheduler after buffering (-537 ps on
``4fbfdc4``, -943 ps on ``30e6f44``, -714 ps on ``753f354``), and timing at
575 MHz is not met.

Requeue, drain and gap stages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We then took ``back_valid`` out of the queue update and split the gap check
further:

- Each engine moves a frame to requeue from its slot into a requeue register
  and offers it to the queue from there. The register takes the next frame
  only once it is empty, so a failed port hands back its two frames in four
  cycles instead of two. The register counts among the frames the engine
  holds, so the link stays blocked until it is empty.
- The drain room of each engine is registered. It counts a drain in every
  cycle in which it was offered, because the drain decision comes back too
  late to be added, so a shed link drains at most every other cycle.
- The shed drain picks its link and flow a cycle ahead, from the queue
  state and the link block, and makes no pick in the cycle of a drain.
- The guard makes the maximum wait compare for each of the three possible
  next counts, and the head change from the queue selects one of them.
- The gap check has three more run stages (the later-container test, the
  bit product and the run end) and two more port stages (the members are
  registered, then the sums, minima and maxima are taken in pairs).

None of these changes touches the take or the path of an AxC packet, so the
close-to-port depth D stays at 48 cycles. In ``unit_sch_gap`` the gap result
settles at most 48 cycles after a table write, within the 64 cycles of the
register chapter.

We ran ``make -C syn timing-cj_sch`` with ``NUM_CORES=2`` on the RTL of
``0e2e362``, which has these changes but not the later guard hold of a new
head. Synthesis took 72 minutes at a peak of 1.0 GB, and the whole target 82
minutes on the shared machine.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Area (um2)
     - Worst setup slack at 1739 ps
     - Failing endpoints
   * - yosys, before buffering
     - 354,096
     - 48,348
     - -5,580 ps
     - 6,577
   * - after ``repair_design``
     - 390,012
     - 53,028
     - -114 ps (TNS -2,461 ps)
     - 45

After buffering no path starts at ``back_valid`` or inside ``u_gap`` any
more, and no slew, capacitance or fanout violation is left. The worst gap
check path (``beats_s6`` to ``work_s7``, 38 cells) keeps +62 ps. The 45
failing endpoints, from ``timing_failing.rpt``:

.. list-table::
   :header-rows: 1

   * - Worst slack (ps)
     - Endpoints
     - Start
     - End
     - Cause
   * - -114
     - 25
     - ``sch_link_port`` (``link_port_q``)
     - ``u_guard`` ``slack_g3``
     - logic depth, 48 cells, the port select of each link's due, the minimum over four links and the slack add
   * - -26
     - 20
     - ``sch_shed`` (``shed_q``)
     - ``u_guard`` ``slack_g3``
     - logic depth, 42 cells, the same minimum

Registering the dues of each port, masked by port and shed state, before
the minimum would take this group apart. It has not been made.

``make -C syn timing-cj_link`` ran on the RTL of ``ad8a755`` with
``NUM_CORES=2`` on the shared machine, and its synthesis alone took about
two hours. The netlist has 443,391 cells and 126,953 um2 before buffering
(worst slack -2,712 ps on 12,471 endpoints, mostly fanout) and 491,776 cells
after it. The failing endpoints after buffering, from
``timing_failing.rpt``:

.. list-table::
   :header-rows: 1

   * - Worst slack (ps)
     - Endpoints
     - Start
     - End
     - Cause
   * - -293 and -277
     - 2
     - port ``fci_data``
     - CRC registers of ``u_fcm_ing``
     - input delay of 522 ps and 30 cells of CRC-32 logic
   * - -289
     - 27
     - ``u_fcm_egr`` RAM macro output
     - ``u_fcm_egr`` ``ck_ok`` and the check pipeline
     - macro clock-to-output of 218 ps and 36 cells
   * - -171 to -10
     - 2,466
     - ports ``reg_lcfg_b0`` and ``reg_act_bank``
     - ``u_hdlc_ing`` FIFO count, ``u_axc_gather`` container RAMs ``u_gq``, ``u_bld`` ``u_tl``, ``u_fcm_egr``
     - input delay and 26 to 35 cells, the configuration words are decoded in the first cycle
   * - -156 to -51
     - 6,336
     - ``u_pkt.u_in`` ``op_s1``
     - ``u_pkt.u_page`` link RAM read and walk, ``u_pkt.u_buf``, ``u_pkt.u_wr``
     - logic depth, 45 to 48 cells from the packetizer input stage into the page allocator
   * - -115 and -89
     - 11
     - ``u_axc_gather.u_cut`` ``axg_c_s2`` and ``axg_min4_s1``
     - ``u_axc_gather.u_cut``
     - logic depth, 44 cells of the next-close search

Registering ``fci_data`` and the configuration ports at the unit boundary,
one more stage between the packetizer input and the page allocator, and a
register after the fast C&M egress RAM would remove these groups. The input
registers and the configuration copies have since been made, and the egress
check was reworked instead of registered (see `Receive CRC and link
inputs`_). The packetizer stage and the next-close search were changed
later (see `Packetizer lookup, gather cut and guard`_). This is the first figure of ``cj_link`` after
buffering. Its earlier runs were a synthesis without buffering on
``ef353a6`` (-9,711 ps) and a synthesis stopped after 31 minutes on
``4fbfdc4``.

Receive CRC and link inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receive buffer of each parser port missed by 85 ps on ``5379be4``, from
``in_sof_s1`` into the CRC register through the byte-serial ``cj_crc32_d64``
and its byte-count select. The CRC now takes every beat as eight bytes, with
the lanes above the byte count set to zero. Zero bytes after the end of a
frame multiply the register by a fixed matrix, so a frame is good when the
register equals the CRC residue carried through its missing lanes. That value
is picked by the byte count of the last beat one stage ahead. The update is
one XOR tree of constant rows for the register and one for the data, and the
rows come from the constant functions in ``rtl/include/cj_crc32_rows.vh``.
Verdicts and latency are those of the old check. ``unit_crc32_rows`` compares
the rows with ``cj_crc32_d64`` on 5,000 random words and byte counts, and
judges 1,000 good and 1,000 corrupted frames of 5 to 124 bytes.

A first version (``fc66dd7``) kept ``cj_crc32_d64`` with its data or its
register input tied to zero. The hierarchical synthesis keeps every module
whole, so constants at its ports do not reach its logic, and in the
canonical netlist both copies had the size of the full module. That version
was stopped during synthesis and never timed.

We ran ``make -C syn timing-cj_prs`` with ``NUM_CORES=2`` on the RTL of
``bc8d84b``, which has the rows inside ``cj_prs_rxq``. The later ``244ca54``
only moves them into the include file. Synthesis took 9 minutes at 250 MB
and the whole target 16.5 minutes. After buffering ``cj_prs`` meets timing
with +361 ps, no failing endpoint and no slew, capacitance or fanout
violation. The worst paths are two output paths of ``u_disp`` (``of_rd`` to
``prs_cm_data`` and ``prs_pb_count``, 21 and 19 cells). In the
``timing_wc.odb`` of that run, the CRC registers keep +963 ps (port 1) and
+972 ps (port 0), and the worst path of the length check ``cj_prs_len``
(``u_nc`` read data to ``bits_s2``, 20 cells) keeps +662 ps. Before
buffering the worst path is again the ``u_flow`` ``gflow_s2`` fanout
(-139 ps, 72 endpoints).

The netlist before buffering grew from 58,791 cells on ``5379be4`` to
94,985. Each ``u_rxq`` now takes 14,297 cells and each ``u_cls``, which
contains the length check, 22,231 (``unit_area.rpt``). The CRC rows are not
the cause. Built alone (below), ``cj_prs_rxq`` has 14,347 cells before
buffering on ``a4aaff2`` and 14,409 with the rows.

``make -C syn timing-cj_link`` was not run again, because its synthesis alone
took about two hours on ``ad8a755``. The link changes were instead timed one
unit at a time, with ``make -C syn timing-<unit> TIMING_UNITS=<unit>
SYNTH_UNITS=<unit>``, which builds the unit as its own top from the same
``config.mk`` and SDC. Every port of the unit then carries the port budget,
also a port that a flop drives inside ``cj_link`` (such as ``bld_bank`` of
``cj_fcm_egr``), and no path across units is seen. The changes are:

- ``cj_fcm_ing`` registers ``fci_valid``, ``fci_data``, ``fci_last`` and
  ``fci_error``, and delays ``trk_bank`` with them, so a frame is policed on
  the same bank as before. A fast C&M frame reaches the packetizer one cycle
  later. The interface chapter gives no latency for this path and needs no
  change.
- ``cj_fcm_egr`` checks the FCS with the CRC rows as the receive buffer does,
  so the path from the FIFO RAM output has no byte-count select. The verdict
  comes in the same cycle as before.
- ``cj_hdlc_ing``, ``cj_axc_gather`` and ``cj_fcm_egr`` copy the scalar
  fields they use (bit order, segment size and frame limit, IQ bytes and
  N_bf, policer rate and burst) of both banks into flops. The bank of the
  data still picks the copy in its own cycle. Only a scalar write reaches
  these units one cycle later, and writes go to the pending bank, which no
  data uses until a commit completes.

On ``9d5cc16`` the unit benches ``unit_pkt``, ``unit_axg``, ``unit_hdlc``,
``unit_fcm_egr_burst``, ``unit_rxq``, ``unit_prs_len`` and
``unit_crc32_rows`` pass, ``make lint`` and ``make elab`` are clean, and of
the top-level tests ``loopback``, ``loopback_ts``, ``hf_inside``,
``reset_core``, ``vsd_ctrl``, ``wide``, ``scm_split3``, ``scm_seg33``,
``fcm_roundtrip``, ``fcm_police``, ``dr46_fcm_over_burst`` and
``dr47_policer_burst_change`` pass. The rest of ``make test`` was not run.

The rows before ran on a copy of the RTL of ``a4aaff2``, the rows after on
``9d5cc16``, both with ``NUM_CORES=2``. Cells and area are after buffering.

.. list-table::
   :header-rows: 1

   * - Unit alone
     - RTL
     - Cells
     - Area (um2)
     - WC setup WNS (ps)
     - TNS (ps)
     - Failing endpoints
   * - ``cj_fcm_egr``
     - ``a4aaff2``
     - 5,811
     - 1,324
     - -370
     - -3,177
     - 28
   * - ``cj_fcm_egr``
     - ``9d5cc16``
     - 5,930
     - 1,353
     - +267
     - 0
     - 0
   * - ``cj_fcm_ing``
     - ``a4aaff2``
     - 9,689
     - 2,425
     - +27
     - 0
     - 0
   * - ``cj_fcm_ing``
     - ``9d5cc16``
     - 9,683
     - 2,428
     - +47
     - 0
     - 0
   * - ``cj_hdlc_ing``
     - ``a4aaff2``
     - 9,631
     - 1,813
     - -336
     - -1,820
     - 11
   * - ``cj_hdlc_ing``
     - ``9d5cc16``
     - 9,906
     - 1,854
     - +126
     - 0
     - 0
   * - ``cj_prs_rxq``
     - ``a4aaff2``
     - 15,814
     - 3,268
     - -52
     - -134
     - 5
   * - ``cj_prs_rxq``
     - ``9d5cc16``
     - 15,908
     - 3,282
     - +359
     - 0
     - 0
   * - ``cj_axc_gather``
     - ``a4aaff2``
     - 126,972
     - 17,323
     - -197
     - -15,104
     - 689
   * - ``cj_axc_gather``
     - ``9d5cc16``
     - 127,917
     - 17,434
     - -167
     - -1,419
     - 11

Notes on the rows, from ``timing_summary.rpt`` and ``timing_failing.rpt``
of each run:

- ``cj_fcm_egr`` failed before from the FIFO RAM output into ``ck_ok``
  through 40 cells. Its worst path after runs from port ``bld_bank``, which
  a flop drives inside ``cj_link``, into ``pol_tokens``.
- ``cj_fcm_ing`` met timing alone before the change too (+27 ps, port
  ``trk_bank`` into ``pol_tokens``). The -293 ps path from ``fci_data`` in
  ``cj_link`` does not appear in a run of the unit alone, so these rows
  neither show that path nor confirm its fix. After the change the worst
  path runs from port ``reg_lcfg_b1`` into ``pol_tokens``, and the pad CRC
  of the finisher (``fin_crc``, 32 cells) keeps +84 ps.
- ``cj_hdlc_ing`` failed before from port ``reg_lcfg_b1`` (the bit order)
  into ``hdi_fifo_cnt`` through 38 cells. After the change the worst path
  runs from ``u_seg`` ``sg_bytes`` into ``hdi_fifo_cnt`` through 39 cells.
- ``cj_prs_rxq`` failed before on the CRC register, from ``in_sof_s1``
  through 38 cells. After the change its worst path is the port path from
  ``dsp_credit`` to ``rxq_frame_start``.
- ``cj_axc_gather`` fails only inside ``u_cut``, before and after, and
  ``u_cut`` was not changed. Before, ``axg_c_s2`` into ``axg_keep_z`` and
  the cut state (-197 ps, 680 endpoints, 49 cells) and ``axg_min4_s1`` into
  ``axg_next_close`` (-190 ps, 9 endpoints). After, ``axg_min4_s1`` into
  ``axg_next_close`` (-167 ps, 8 endpoints, 43 cells) and ``axg_c_s2`` into
  ``axg_keep_z`` (-106 ps, 3 endpoints, 42 cells). The difference comes from
  synthesis and buffering of an unchanged module. No failing path starts at
  a port or ends in the group queue ``u_gq`` in either run, so the port path
  into ``u_gq`` seen in ``cj_link`` is not reproduced alone either.

Of the ``cj_link`` groups on ``ad8a755``, the configuration paths into the
builder (``u_bld`` ``u_tl``) and the ``reg_act_bank`` paths through the
tracker are left and have not been changed. The packetizer group and the
next-close search are taken up in the next section. ``cj_link`` as a whole
has not been timed with any of these changes.

Packetizer lookup, gather cut and guard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four units were changed for timing and timed alone with ``make -C syn
timing-<unit> TIMING_UNITS=<unit> SYNTH_UNITS=<unit> NUM_CORES=1`` and the
default buffered settings (``repair_design`` only, fanout limit 16,
utilization 40), on the shared machine. A unit alone carries the port budget
on every port, so a port path in these runs may not exist inside the block.

.. list-table::
   :header-rows: 1

   * - Unit alone
     - RTL
     - Cells after buffering
     - Area (um2)
     - WC setup WNS (ps)
     - TNS (ps)
     - Failing endpoints
   * - ``cj_pkt``
     - ``7abe12f``
     - 125,162
     - 45,934
     - -125.6
     - -310,049
     - 6,581
   * - ``cj_pkt``
     - ``0cd1edc``
     - 126,292
     - 46,042
     - +221.9
     - 0
     - 0
   * - ``cj_axc_gather``
     - ``7abe12f``
     - 134,939
     - 18,407
     - +63.3
     - 0
     - 0
   * - ``cj_axc_gather``
     - ``349eaf6``
     - 134,676
     - 18,398
     - +227.7
     - 0
     - 0
   * - ``cj_sch``
     - ``e33c0dc``
     - 389,615
     - 53,033
     - -7.9
     - -7.9
     - 1
   * - ``cj_sch``
     - ``71fff2c``
     - 390,674
     - 53,216
     - +22.4
     - 0
     - 0
   * - ``cj_hdlc_egr``
     - ``cc37283``
     - 28,984
     - 8,158
     - -108.2
     - -37,988.5
     - 502
   * - ``cj_hdlc_egr``
     - ``3164699``
     - 29,558
     - 8,197
     - -100.7
     - -253.1
     - 3

The changes are these.

- Packetizer writer (``0cd1edc``). The writer read the mode, length,
  current page and bank of its word's flow, the flow's enable and page cap
  in both banks and its page count through 36-way and 72-way selects on
  ``op_flow``, and its page decision fed the allocator, the link RAM write
  and the write queue in the same cycle. It now reads these fields in the
  cycle the word is loaded into the writer stage, into the ``_s1`` copies of
  ``cj_pkt_wr``, so the decision starts from flops. No cycle is added. A
  same-flow word ahead is forwarded, a page allocated or freed while the
  word waits corrects the page count copy (``pg_freed`` from
  ``cj_pkt_page``), and a flow table word 0 write corrects the enable and
  cap copies (``ft_word0_*`` from ``cj_pkt_ftab``). ``cj_pkt_sva`` checks
  every copy against its field while a word is in the stage (``a_look_*``),
  and ``unit_pkt`` has a phase with two capped flows written back to back
  while their pages return. The worst internal path is now ``op_s1`` into
  the link RAMs of ``u_page`` (+258.7 ps, 37 levels). Synthesis of
  ``cj_pkt`` alone peaks at 6.6 GB.
- Gather cut (``b872d71``, ``349eaf6``). The four-way and eight-way
  minimums of the next-close search are balanced trees of two-way minimums,
  and the keep count has one subtractor per stuffing source, so the
  distance compare drives only the last mux into ``axg_keep_z``. Registers
  and cycles are unchanged, and a yosys equivalence check of ``cj_axg_cut``
  against the old RTL proved all 3,820 points (run by hand, not a make
  target). On the current RTL the gather alone met timing before the change
  too, so the -167 ps of ``9d5cc16`` did not return. The worst paths now
  end in the group queue ``u_gq``.
- Guard (``e33c0dc``). Each port keeps its own copy of every link's due,
  masked with the next values of the link-port and shed registers, so the
  copy equals the masked due in every cycle and the guard's view is no
  older than before. The minimum over four links is a tree of pairs and the
  slack add saturates on its carry. ``a_port_due`` in the scheduler checker
  compares each copy with the masked due. ``slack_g3`` now keeps +330 ps.
  The one endpoint left ran from ``bf_cycles_q`` into ``u_gap``
  ``cfg_period`` (40 cells, the product of N_bf and BF_CYCLES in one
  cycle). The product is now formed from two byte halves over two cycles
  (``71fff2c``). The gap result settles one cycle later at most, and
  ``unit_sch_gap`` still sees every result settle within 48 of its 64
  cycles. With it ``cj_sch`` meets timing after buffering (+22.4 ps, no
  failing endpoint; before buffering -5,514.7 ps on 6,577 endpoints, the
  ``tbl_addr_q`` fanout). The worst path is now the format stage of each
  engine, ``a_first_s1`` into ``crc_s2`` (33 levels), and the period
  halves keep +133.4 ps.
- Slow C&M transmitter (``3164699``). The held-frame count of the egress
  stop is an adder tree (+622.9 ps before buffering into ``fl_held``, read
  by hand with OpenSTA), and the unit is split into ``cj_hdlc_egr``,
  ``cj_hdlc_tx_head`` and ``cj_hdlc_tx_ring``, which costs about 600 cells
  of hierarchy. The three failing endpoints after buffering are ``sg_d``
  from the input port ``prs_cm_seq`` (input delay 521.7 ps, 30 levels), the
  input stage path that the layout repairs.

``load_full`` gives the same worst latency (219 cycles, 11 of 2,277 packets
per port above 200) before and after each change, with identical logs and
captures for the guard and gather changes.

Link on ``817c768``
~~~~~~~~~~~~~~~~~~~

We ran ``make -C syn timing-cj_link NUM_CORES=2`` on a clone of the tree
whose last RTL commit is ``817c768``, on the shared machine. Synthesis took
19 minutes at a peak of 5.8 GB, and buffering and timing took 4 minutes.
The netlist has 16 ``fakeram7_2048x39``, 56 ``fakeregfile_128x64`` and 4
``fakeregfile_64x64``.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Area (um2)
     - Worst setup slack at 1739 ps
     - TNS (ps)
     - Failing endpoints
   * - yosys, before buffering
     - 469,756
     - 133,362.4
     - -2,608.4 ps
     - -2,432,417.7
     - 5,678
   * - after ``repair_design``
     - 522,273
     - 139,920.3
     - -40.2 ps
     - -158.7
     - 8

Before buffering the worst paths are fanouts of registered table addresses
(``u_pkt.u_ftab`` ``tbl_addr_q`` into the flow table macro, -2,608.4 ps)
and of the slow C&M ring write address, which buffering removes. After
buffering no slew, capacitance or fanout violation is left, and every port
has both port delays. The eight failing endpoints all start at a port:

.. list-table::
   :header-rows: 1

   * - Worst slack (ps)
     - Endpoints
     - Start
     - End
     - Cause
   * - -40.2
     - 3
     - port ``reg_act_bank``
     - ``u_bld.u_tl`` ``lead_s_dec``, ``lead_s_zero``
     - input delay and 26 cells, the active-bank select of the start ToD
       ahead of the lead subtract
   * - -32.9
     - 1
     - port ``prs_cm_seq``
     - ``u_hdlc_egr`` ``sg_above``
     - input delay and 30 cells, a carry chain of the sequence window
       compare
   * - -22.9
     - 4
     - port ``reg_act_bank``
     - ``u_fcm_egr`` ``pol_tokens``
     - input delay and 29 cells, the builder bank select ahead of the
       policer rate add and burst compare

Inside the block ``reg_act_bank`` leaves a flop of ``cj_reg_commit`` and
``prs_cm_seq`` a flop of ``cj_prs``, but ``cj_link`` alone gives every
port 30 % of the period. Three changes take the register ports out of these
paths and out of the tracker:

- The timeline registers the start ToD, BFN and HFN of the active bank
  before its ToD compares, its lead subtract and its label product. The
  state machine reads them at least one cycle after it sees the enable,
  and the timed start is armed ten cycles after the enable, when the five
  stages of the lead compare have settled. Only a commit that changes the
  start time while the timeline is armed is seen one cycle later.
- The builder copies T, B and L of both banks into flops for the
  generator, prefetch and assembly, and the tracker copies the ingress
  enable, B and T of both banks. Each user still selects its bank in its
  own cycle, so only a scalar write, which goes to the pending bank,
  arrives one cycle later. ``a_cfg_copy`` in the tracker checker and
  ``a_gen_cfg_copy`` in the builder checker compare the copy in use with
  its field.
- The fast C&M egress policer forms the bucket fill, the fraction and the
  burst check for both banks and lets the builder bank select them last.
  The result is the same in every cycle.

The ``prs_cm_seq`` path of ``cj_hdlc_egr`` has not been changed.
Registering the sequence number with its segment at the input of
``cj_hdlc_egr``, before the window compare, would remove it.

We timed the three changed units alone with ``make -C syn timing-<unit>
TIMING_UNITS=<unit> SYNTH_UNITS=<unit> NUM_CORES=3`` on the RTL of
``8ac2c4c``. Each carries the port budget on every port, as ``cj_link`` does
for ``reg_act_bank``, ``reg_lcfg_b0`` and ``reg_lcfg_b1``.

.. list-table::
   :header-rows: 1

   * - Unit alone
     - RTL
     - Cells after buffering
     - Area (um2)
     - WC setup WNS (ps)
     - Failing endpoints
   * - ``cj_bld``
     - ``8ac2c4c``
     - 62,441
     - 9,076.1
     - +373.0
     - 0
   * - ``cj_trk``
     - ``8ac2c4c``
     - 4,148
     - 604.5
     - +575.4
     - 0
   * - ``cj_fcm_egr``
     - ``8ac2c4c``
     - 6,272
     - 1,389.2
     - +176.3
     - 0

The worst path of ``cj_bld`` now runs from port ``reg_act_bank`` into the
prefetch label ``n_bfn`` of ``u_pf`` (24 cells), and no ``u_tl`` path is
among its ten worst, which keep +474.8 ps or more. The worst path of
``cj_fcm_egr`` runs from port ``prs_fc_count`` into ``pol_tokens`` (24
cells), and that of ``cj_trk`` from port ``reg_cmt_hf`` into the commit
label difference (14 cells). ``cj_link`` as a whole has not been timed with
these changes.

On ``f404633``, which adds the two checker properties, ``make lint`` and
``make elab`` are clean, and these 20 tests pass: ``unit_fcm_egr_burst``,
``loopback``, ``loopback_ts``, ``hf_inside``, ``bfn_wrap``, ``timed_start``,
``wide``, ``wide_sweep1``, ``wide_sweep2``, ``reset_core``, ``cmt_refuse``,
``vsd_ctrl``, ``fcm_roundtrip``, ``cfg_change_axc``, ``cfg_change_stuff``,
``cfg_change_map``, ``fcm_police``, ``egress_restart``,
``dr46_fcm_over_burst`` and ``dr47_policer_burst_change``. The rest of ``make test`` was not run.

Layout
------

``make -C syn pnr-<name>`` runs the flow to the end for one entry of
``PNR_UNITS``, and ``make -C syn layout-summary-<name>`` then reads the
finished layout (``SYN_BUILD`` may point at a layout built elsewhere, and
``SUMMARY_DIR`` takes the summary and its log). The summary gives cells,
area, macros, setup and hold WNS and TNS at WC and BC of the routed design
with the extracted parasitics, the flow's own worst slacks, routed nets and
router DRC violations. A layout passes when every signal net with two or
more pins has wires in ``6_final.odb``, the router reports no DRC
violation, no corner has negative setup or hold slack, and every port other
than a clock has both a minimum and a maximum delay in the constraints as
OpenSTA holds them. A missing report, report section or metric writes no
summary and fails. A layout that misses a requirement gets its summary with
the reasons on its last line, and the target fails.

We checked the failures on hand-written flow reports, one input missing at
a time: the ``finish report_worst_slack`` section of ``6_finish.rpt``, the
``finish__timing__hold__ws`` metric of ``6_report.json``, the file
``5_2_route.json``, and ``6_final.odb``. Each run failed with no summary,
naming what was missing. We also ran the routing and port checks of the
script alone on the globally routed database of the ``cj_hdlc_egr`` layout
below (``5_1_grt.odb``). All 25,286 signal nets counted as unrouted, as they
should before detailed routing, and all 2,195 ports other than ``clk`` had
both delays once the supply ports ``VDD`` and ``VSS`` of the power grid were
left out of the check. The corner loop of the script on the same database,
with global-route parasitics in place of the extracted ones, gave a setup
WNS of -0.6 ps at WC and +341.7 ps at BC and a hold WNS of +58.8 ps at WC and
+20.4 ps at BC, which agrees with the flow's figure for that stage. The
summary of the routed design follows.

The first layout of ``cj_hdlc_egr`` at full size (``make -C syn
pnr-cj_hdlc_egr PNR_UNITS=cj_hdlc_egr NUM_CORES=2``) ran to the end on a copy
of the tree at ``5d4cafa`` (RTL of ``b738eac``), which still has the ring write
fault described under Netlist simulation. The fix changes the lane index of
one byte rotation and nothing else, so we expect the same size and timing,
but the layout has not been repeated on the fixed RTL. ``make -C syn
layout-summary-cj_hdlc_egr`` on the finished layout passes:

.. list-table::
   :header-rows: 1

   * - Figure
     - ``cj_hdlc_egr``, RTL ``b738eac``
   * - Cells (with taps and fill), area
     - 73,476, 15,495.1 um2
   * - Macros
     - 16 ``fakeregfile_128x64``
   * - Setup WNS at WC, at BC
     - +9.4 ps, +367.6 ps (TNS 0 at both)
   * - Hold WNS at WC, at BC
     - +57.3 ps, +20.7 ps (TNS 0 at both)
   * - Routed signal nets
     - 25,286 of 25,286
   * - Router DRC violations
     - 0
   * - Ports with both port delays
     - 2,195 of 2,195

The run took 3 h 55 min with two cores, of which detailed routing took
2 h 36 min at a peak of 9.6 GB, global placement 24 min and global routing
30 min. The flow's stage figures before routing were:

.. list-table::
   :header-rows: 1

   * - Stage
     - Instances
     - Setup WNS at WC (ps)
     - Hold WNS (ps)
     - Wall time
   * - floorplan, macros, taps and power grid (die 19,049.8 um2,
       utilization 40 %)
     - 22,545
     -
     -
     - 5 min
   * - placement, to detailed placement
     - 23,687
     - -24.9
     - +10.2
     - 33 min
   * - clock tree
     - 25,969
     - +5.5
     - +0.05
     - 6 min
   * - global routing, after repair
     - 25,986
     - -0.6 (TNS -1.1)
     - +20.4
     - 30 min

Pin placement fitted at ``CORE_UTILIZATION`` 40. The repair after global
routing took the estimated setup slack from -108.2 ps on 632 endpoints
(the worst at ``wr_data`` and ``sg_d`` of the input stage) to +0.1 ps with a
setup margin of zero, and detailed routing with the extracted parasitics
ended at +9.4 ps.

The next pieces of ``PNR_UNITS`` were laid out one after the other
with ``make -C syn pnr PNR_UNITS="cj_fcm_egr cj_hdlc_ing cj_fcm_ing
cj_prs_rxq" NUM_CORES=2`` on a copy of the tree at ``cc37283`` (its RTL
is that of ``cbe635b``), while other synthesis and simulation runs shared
the machine. Each figure below is from ``make -C syn
layout-summary-<unit>`` on the finished layout, and a unit without a row
had not finished.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (with taps and fill)
     - Area (um2)
     - Macros
     - Setup WNS WC, BC (ps)
     - Hold WNS WC, BC (ps)
     - Nets routed, DRC
     - Wall time
   * - ``cj_fcm_egr``
     - 16,789
     - 2,844.9
     - 2 ``fakeregfile_128x64``
     - +65.5, +648.1
     - +38.6, +13.9
     - 6,866 of 6,866, 0
     - 86 min (detailed routing 69 min at 2.8 GB)
   * - ``cj_hdlc_ing``
     - 25,089
     - 3,949.3
     - 2 ``fakeregfile_128x64``
     - +171.2, +798.6
     - +69.9, +16.7
     - 10,235 of 10,235, 0
     - 65 min (detailed routing 43 min at 3.8 GB)
   * - ``cj_fcm_ing``
     - 28,409
     - 5,111.4
     - 4 ``fakeregfile_128x64``
     - +61.6, +719.7
     - +53.6, +6.7
     - 10,063 of 10,063, 0
     - 53 min (detailed routing 35 min at 4.1 GB)

Every summary passes, with no negative TNS at either corner and both port
delays on every port.

Hierarchical block netlist
--------------------------

``make -C syn synth-top-hier`` builds the block from unit netlists instead of
one synthesis of the top level:

* The top level is synthesized with ``cj_link``, ``cj_sch``, ``cj_prs`` and
  ``cj_reg`` as black boxes, flat and only up to the yosys netlist, because
  the flow's hierarchy cost pass and its database both stop on a black box.
  What is left is the two reset synchronizers (9 cells, 1.9 um2).
* ``assemble_hier.py`` puts the last netlist of every unit in ``HIER_UNITS``
  under that shell. Every module of a unit netlist other than the unit
  itself gets the unit name as a prefix, because units synthesized apart can
  hold different modules of one name. The parameters on the unit instances
  are dropped.
* ``sta_hier.tcl`` times the result in OpenSTA at WC with
  ``constraint.sdc`` for ``cj_roe_top`` and writes ``hier_summary.rpt`` and
  ``hier_paths.rpt`` to ``build/syn/top_hier/``. The summary gives cells,
  area, macros and the worst setup slack of the endpoints in each unit
  instance, and the same for the block.

``cj_link`` is synthesized once with ``LINK`` 0 and stands for all four
links. The links differ only in the link number that ``cj_tbl_in`` and its
users compare against a table write, so the assembled netlist serves area and
timing, not simulation. A unit without a netlist stays a black box, whose pins
neither start nor end a timed path, and the target then prints its summary
and fails.

We ran ``make -C syn synth-cj_prs``, ``synth-cj_reg`` and ``synth-cj_sch``
one after another with ``NUM_CORES=1`` on the RTL of ``cdb70ec``, on the
shared machine, and then ``make -C syn synth-top-hier``. Synthesis took 7,
12 and 33 minutes at peaks of 0.54, 0.72 and 1.4 GB, and the assembly and
timing of the block 2 minutes 48 seconds. The timing is before buffering, as
in the unit table above.

.. list-table::
   :header-rows: 1

   * - Instance
     - Netlist
     - Cells
     - Area (um2)
     - Macros
     - WC setup WNS (ps)
   * - ``g_link[0..3].u_link``
     - missing (black box)
     -
     -
     -
     -
   * - ``u_sch``
     - ``make -C syn synth-cj_sch``
     - 353,823
     - 48,337.4
     - 2 ``fakeregfile_128x64``
     - -5,553.3
   * - ``u_prs``
     - ``make -C syn synth-cj_prs``
     - 94,985
     - 16,819.9
     - 12 ``fakeregfile_128x64``
     - -139.4
   * - ``u_reg``
     - ``make -C syn synth-cj_reg``
     - 130,922
     - 22,733.1
     - 20 ``fakeregfile_128x64``
     - -83,738.7
   * - top level
     - shell
     - 9
     - 1.9
     - none
     - +943.1 (top-level ports and synchronizers)
   * - block without the links
     -
     - 579,739
     - 87,892.2
     - 34 ``fakeregfile_128x64``
     - -83,738.7 (7,701 of 89,718 timed endpoints fail)

Each unit fails on the paths it fails alone: the ``init_done`` fanout into
the flow counter RAM in ``cj_reg``, the registered table address
``tbl_addr_q`` into the guard and gap tables in ``cj_sch``, and the
``u_flow`` ``gflow_s2`` fanout in ``cj_prs``. Alone the three fail on 7,712
endpoints. In the block 11 fewer fail. We take these to be endpoints reached
only from unit inputs that the missing links drive, which are not timed, but
did not check them path by path. The synthesis of ``cj_link`` for this run
(``NUM_CORES=1``) was killed by the kernel's out-of-memory killer after 19
minutes, at 4.3 GB, while the other builds on the machine held the rest of
its 24 GB. It was not started again, because it had needed 6.2 GB and about
two hours before.

On ``817c768`` ``make -C syn synth-cj_prs`` and ``synth-cj_reg`` ran with
``NUM_CORES=3`` on the same clone as the ``cj_link`` run above (10 and 40
minutes at peaks of 0.54 and 0.73 GB on the loaded machine). Before
buffering ``cj_prs`` has 95,201 cells and 16,824.9 um2 (94,985 and 16,819.9
on ``cdb70ec``), and ``cj_reg`` 134,161 cells and 24,238.9 um2 (130,922 and
22,733.1). Each fails on the same fanout as before, ``cj_prs`` by 139.4 ps
on 72 endpoints and ``cj_reg`` by 83,762.4 ps on 1,024 (``pclk`` +6,505.3
ps). The ``cj_sch`` synthesis of that RTL was stopped to
keep memory free on the shared machine, so the block has not been assembled
on ``817c768``.

Netlist simulation
------------------

``make -C syn netlist-sim`` runs ``dv/unit/hdlc/tb_hdlc_egr_gl.sv`` in
Icarus Verilog twice, first on the RTL of ``cj_hdlc_egr`` with
``CJ_SYNTH_MACROS`` and the macro models of ``syn/models/``, then on the
synthesized netlist (``NETLIST_SIM_NETLIST``, by default the yosys netlist in
``build/syn/cj_hdlc_egr``) with the platform's ASAP7 cell models (the TT
Verilog files, which hold the cell functions of every corner). The
simulation is functional, without delays or timing checks. Every flop starts
unknown, every input is unknown for the first four cycles of reset, and the
macros start with random words (``+cj_ram_random``), as a RAM does at
power-up. The bench sends twelve frames of one to five segments of 64 bytes,
some ending off a byte boundary, with the second and third segments of one
frame swapped. The builder takes one byte in six cycles on average. An
independent bit-serial decoder in the bench checks every frame on the line
against its body and its FCS, the sent, reassembly and duplicate events are
counted, and ``hdo_cm_ready``, ``hdo_ev`` and every taken ``hdo_byte`` must be
known in every cycle after reset.

No top-level netlist exists (see above), so no top-level test ran on a
netlist. The unit's own bench ``tb_hdlc.sv`` uses unpacked structures of
queues, which Icarus 13 does not compile, so it was not run on the netlist
either. The top-level testbench was not tried in Icarus. The new
bench covers reassembly in order and with one swap, not loss, duplicates,
aborts or a reset inside a frame.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
   * - RTL of ``cdb70ec`` with macro models
     - pass, 12 of 12 frames, outputs known from the end of reset
   * - ``cj_hdlc_egr`` yosys netlist of ``cdb70ec``, 22,753 cells
     - pass, 12 of 12 frames, outputs known from the end of reset
   * - ``cj_hdlc_egr`` yosys netlist of ``b738eac`` (the layout above)
     - fail, 10 of 12 frames reach the line with a good FCS over wrong bytes
   * - RTL of ``b738eac`` with behavioural RAMs
     - fail, unknown bytes on the line from the second frame on

The two ``cdb70ec`` rows are one run of the target, which took 4 minutes 22
seconds at a peak of 259 MB on the shared machine. The two ``b738eac`` rows
ran the same bench by hand before the target existed, the netlist with the
same models and the RTL with the behavioural RAM models instead of the macro
models.

The failures on ``b738eac`` came from the rotated ring write of
``cj_hdlc_egr``. It took the input lane of each ring lane as
``wr_data[8*(lane[2:0]-wr_lane)+:8]``, where the difference is 32 bits wide,
so a lane that wraps into the next ring word indexed past the word. That is
undefined by the language rules. Icarus returned unknown bytes, and the
yosys netlist put wrong bytes on the line. Verilator kept only the low
bits of the index, which gives the intended lane, so ``unit_hdlc`` and the
top-level tests passed. The difference is now held in a 3-bit variable.
``make lint``, ``unit_hdlc`` and the top-level tests ``scm_split3``,
``scm_split3_dup``, ``scm_split3_loss`` and ``scm_split3_reorder`` pass on
``cdb70ec``. The rest of ``make test`` was not run on it.

The later RTL gave ``cj_hdlc_egr`` the input ``bld_run``, whose falling edge
starts the egress stop flush, and the netlist bench was not given it, so the
port floated. In the RTL run ``if (fl_run_q && !bld_run)`` takes its else
branch when the condition is unknown, so the RTL half still passed. In the
gates the unknown passes through the enable of the ``fl_req`` flop and
spreads from there, and of the 572 flops with a reset, 1 was unknown at
17 ns, 37 at 30 ns (``hdo_ev`` among them) and 523 at 60 ns. The bench then
counted an unknown ready as a taken word and waited out its line limit, so
the target seemed to hang. The fault was in the bench, and the RTL was not
changed. The bench now drives ``bld_run`` high from the fourth cycle of
reset, both compile steps run Icarus with ``-Wportbind`` and the target
fails on a dangling input port, an unknown ready counts as not taken, and a
watchdog ends the run with ``FAIL`` when a word is not taken in 20,000 cycles
or the run has not finished in 1,000,000.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
   * - RTL of ``3164699`` (the split transmitter) with macro models
     - pass, 12 of 12 frames, outputs known from the end of reset
   * - ``cj_hdlc_egr`` yosys netlist of ``3164699``, 25,572 cells
     - pass, 12 of 12 frames, outputs known from the end of reset
   * - the same netlist with the bench of the fix without ``bld_run``
     - fail at the watchdog, no ``hdo_cm_ready`` in 20,000 cycles for the
       first word, ready, events and byte unknown

The passing run of the target took 2 minutes 27 seconds at a peak of
291 MB. ``bld_run`` is never lowered in this bench, so the egress stop is
not covered on the netlist.

Document checks
---------------

``make lint-docs`` is part of ``make lint`` and runs two scripts of
``dv/scripts`` in about a second.

``check_regs_header.py`` reads every list-table of ``doc/registers.rst``
and every line of ``sw/cj_roe_regs.h``. It compares the window bases and
strides, the register offsets, the ID and VERSION reset values, every field
position and mask, the scalar word numbers, the subchannel classes, the
refusal codes and the counter numbers, and it evaluates the address macros
of the header at the first and last index of each table. A chapter entry
without its define fails, and so does a define that the chapter does not
give. Header names that differ from the chapter are listed in the mapping
tables of the script. The register constants of the testbench are compared
with the header by the same script.

``check_top_ports.py`` resolves the port list of ``cj_roe_top`` with the
localparams of its include files and compares name, direction and total
width with the port table of ``doc/interface.rst`` in both directions.

A table row, header line or port declaration that a script cannot read
fails the check. The scripts do not compare:

- the access column, because the header carries no access type;
- descriptions, timing and the rules given in prose (access rules,
  interrupt bounds, commit, port gap check, counter semantics);
- the sync word byte layout, which is held as fixed text so that a change
  fails, and the bit layout of the MASK words;
- counts without a define in the header (256 MAP entries, 32 containers
  and masks, 64 RXMAP entries, 32 scalar words);
- ``rtl/include/cj_regmap.vh``, and the address arithmetic that the
  testbench writes inline (table strides and the scalar word bits of
  ``program_link``). These were read by hand and agree.

Not run
-------

* The whole top level in one synthesis run. It was stopped at 20 GB during
  technology mapping, and the figures above are the sum of the units. The unit
  netlists add up to about 3.10 million cells (with ``cj_link`` from the first
  synthesis), far above the 400,000 at which we would try the top level
  again, so it was not attempted.
* The whole block in one run, this time. The unit netlists after buffering
  add up to about 2.6 million cells (four ``cj_link``, ``cj_sch``,
  ``cj_prs`` and ``cj_reg``), the machine had 1 to 8 GB free while the
  other engineers built and simulated, and the last attempt passed 20 GB,
  so we did not start it. Whole-block synthesis does not fit this machine as
  it is shared, and the unit figures remain the only ones.
* ``repair_timing`` on ``cj_prs``, which has nothing to repair on ``4fbfdc4``, and on every
  failing endpoint of ``cj_sch``, which was stopped as described above.
* A layout of ``cj_link``, ``cj_sch``, ``cj_prs`` or ``cj_reg`` whole.
  Every one of them is well over 40,000 cells, so ``make pnr`` lays out
  the pieces of ``cj_link`` that fit at full size (``PNR_UNITS``). A layout
  of ``cj_prs`` alone on ``a4aaff2`` stopped at I/O placement at
  ``CORE_UTILIZATION`` 40 (9,863 pins need a die perimeter of 947 um, PPL-0024)
  and was not finished at 28.
* A layout at reduced size. It would count only after the unit's own tests
  pass at that size, and no unit testbench runs at a reduced size.
* BC corner and hold timing of the unit netlists. Both corners are read
  only in the layout summary, and the unit timing above is WC setup.
* Simulation of the netlist of a whole unit other than ``cj_hdlc_egr``
  (see Netlist simulation) and of the top level, which Icarus cannot compile.
