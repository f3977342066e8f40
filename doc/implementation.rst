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
   * - ``cj_axg_cfg`` ``u_mask``, ``cj_sch`` ``u_rate_ram``
     - 512 x 32
     - 5
     - ``fakeregfile_128x64``, 2 words a row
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

In all, the design uses 64 ``fakeram7_2048x39``, 174 ``fakeregfile_128x64`` and
16 ``fakeregfile_64x64``. The remaining arrays (the HDLC transmit lanes at
exactly 4,096 bits, page lists, container tables and small queues) stay in
flops.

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

RESULTS_PLACEHOLDER
