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
   * - ``syn/Makefile``
     - ``synth`` and ``pnr`` targets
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
keep the port behaviour of the behavioural model exactly.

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
   * - ``cj_pob`` ``u_val_ram``
     - 32768 x 3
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
   * - ``cj_hdlc_egr`` ring banks (``cj_ram_dpm``)
     - 256 x 64, byte enables
     - 8
     - ``fakeregfile_128x64``, byte enables through the bit mask
     - 2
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
   * - ``cj_reg_commit`` ``u_snoop``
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

In all, the design uses 64 ``fakeram7_2048x39``, 190 ``fakeregfile_128x64`` and
16 ``fakeregfile_64x64``. The remaining arrays (page lists, container tables
and small queues) stay in flops.

The slow C&M transmit ring is two banks of even and odd 64-bit words. A word
of input lands at any byte address, so it spans two neighbouring words, one
in each bank, and both parts are written in the same cycle through the byte
enables. This keeps one input word per cycle without a read-modify-write.
In all, the design uses 64 ``fakeram7_2048x39``, 186 ``fakeregfile_128x64`` and
16 ``fakeregfile_64x64``. The remaining arrays (the HDLC transmit lanes at
exactly 4,096 bits, page lists, container tables and small queues) stay in
flops.

The subchannel map is kept twice in ``cj_cwd`` because a lookup and a
pending-bank readback can come in the same cycle and the register file has one
read port. The commit snoop table merges each table word into its entry by a
read-modify-write. Some arrays stay in flops although their units read them
one entry at a time elsewhere, because another reader takes many entries in
one cycle:

- the scalar banks in ``cj_reg`` (4,096 bits each), read whole by every link;
- the flow field copies in ``cj_pkt_ftab`` (sequence starts 2,232 bits), all
  loaded into the writer on a bank change;
- the container table in ``cj_axg_cfg`` (5,760 bits with its derived
  fields), because the fields of every container feed the gather at once;
- the builder copy of the subchannel map (``cj_bld_pf``, two 3,584-bit
  arrays), because both banks are read in one cycle during a commit.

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
     - false path

The two reset ports at the top level only clear the ``cj_rst_sync`` pipes,
which release reset on their own clock. When a unit is built alone, its reset
ports come from those pipes and are timed like data inputs. The APB side meets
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
   make pnr                          # every unit in PNR_UNITS, to finish

``NUM_CORES`` defaults to 4. The flow's synthesis recipe runs twice under a
parallel make, so the flow itself is always called with ``-j1``, while the
units can be built in parallel (``make -C syn -j3 synth``).

The whole top level does not fit in synthesis on a 24 GB machine (yosys
passed 20 GB in its technology mapping and was stopped), so ``make synth``
builds the four large units one by one: ``cj_link`` (once, for one of the four
links), ``cj_sch``, ``cj_prs`` and ``cj_reg``. The top level adds only the two
reset synchronizers to four links and the three shared units. ``make pnr``
uses the same units, from the same ``config.mk`` and ``constraint.sdc``.

Results
-------

We ran ``make -C syn -j3 synth`` with ``NUM_CORES=4`` on the RTL of commit
``ef353a6`` with the macro wrappers added. Synthesis of ``cj_link`` took 38
minutes and 6.2 GB, and each shared unit took about 11 minutes. Area includes
the macros. Timing is OpenSTA at the WC corner (SS, 0.63 V, 100 C) on the
synthesized netlist, with ideal clocks, no wires and no buffering.

.. list-table::
   :header-rows: 1

   * - Unit (``make -C syn synth-<unit>``)
     - Instances in the top level
     - Cells
     - Area (um2)
     - Macros
     - WC setup WNS (ps)
     - Failing endpoints
   * - ``cj_link``
     - 4
     - 652,172
     - 152,601
     - 16 ``fakeram7_2048x39``, 36 ``fakeregfile_128x64``, 4 ``fakeregfile_64x64``
     - -9,711
     - 34,193
   * - ``cj_sch``
     - 1
     - 222,878
     - 30,157
     - 2 ``fakeregfile_128x64``
     - -2,641
     - 1,120
   * - ``cj_prs``
     - 1
     - 58,273
     - 11,628
     - 12 ``fakeregfile_128x64``
     - +99
     - 0
   * - ``cj_reg``
     - 1
     - 212,583
     - 32,395
     - 16 ``fakeregfile_128x64``
     - -85,275 (``pclk`` +6,583)
     - 1,031
   * - whole block (sum)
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
Synthesized alone from the same config and SDC, ``cj_hdlc_egr`` now takes
13,559 cells and 2,871 um2 (four ``fakeregfile_128x64``), and its worst setup
slack at the slow corner after synthesis is +65.0 ps with no failing
endpoint. Layout of the unit has not been run. The cj_link figures above
predate the change. The per-module
figures are in ``build/syn/<unit>/unit_area.rpt``.

Worst setup paths
~~~~~~~~~~~~~~~~~

Most of the negative slack comes from nets that are not yet buffered. A table
write address or data bit from a port or a single flop reaches hundreds of
flop enables or macro mask and data pins through one small gate, and the slew
alone costs several nanoseconds. The flow buffers these nets after placement,
so the negative slack above is pessimistic, and the paths below are listed for
their logic and not for their exact slack.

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

The paths that will remain after buffering are the decodes of ``reg_tbl_addr``
into wide per-entry enables in ``cj_axc_scatter``, ``cj_axg_cfg`` and
``cj_sch_guard``, the ``back_valid`` fan-out in ``cj_sch_eng``, and the
feedthrough from ``pob_fev_valid`` to ``reg_pkt_fev_ready``. The feedthrough
has no flop on either side, so it gets only 40 % of the period at any
placement. ``cj_prs`` meets timing with 99 ps to spare
(``u_rxq`` ``in_sof_s1`` to the CRC register ``crc_q``).

The scheduler figures above come from the RTL before three changes, and
``cj_sch`` has not been synthesized since. It now registers the table bus at
its input and decodes it in the next cycle. A take waits on registered slot
and link state, so ``back_valid`` no longer reaches the queue update and the
guard in one cycle. The queue tails and token buckets moved behind
``cj_ram_dp``, and the port gap check (``cj_sch_gap``) was added.

Not run
-------

* The whole top level in one synthesis run. It was stopped at 20 GB during
  technology mapping, and the figures above are the sum of the units.
* Timing after buffering (floorplan or placement), so no WC figure above
  includes repair of the high-fanout nets.
* ``make pnr``. Every unit is well over 40,000 cells (``cj_prs`` is the
  smallest at 58,273), so a routed result will need smaller units or reduced
  sizes. At the usual rate of about 30,000 cells an hour, a ``cj_link`` run
  would take most of a day.
* The BC corner and hold timing. Both corners are set up for the flow, but only
  the WC setup figures were read.
* Simulation of the synthesized netlist. The macro models in ``syn/models/``
  were checked only against the wrapper behavioural models, with random
  reads and writes (including same-address collisions) on every array shape
  in the table above, in Icarus.
