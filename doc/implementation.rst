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
     - OpenROAD buffering pass and WC and BC timing on the synthesized
       netlist
   * - ``syn/layout_summary.tcl``
     - summary of a finished layout, with WC and BC timing of the routed design
   * - ``syn/hold_buffers.tcl``
     - lifts the resizer's hold buffer cap before clock tree and global route
   * - ``syn/assemble_hier.py``, ``syn/assemble_sim.py``
     - block netlist from the unit netlists, and mixes of netlists and RTL
       for netlist simulation
   * - ``syn/strip_cell_timing.py``
     - copy of the ASAP7 cell models without timing, and with two-state
       UDPs for Verilator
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
with no other macro. These are the counts of the table below. At 512 x 128
and 256 x 64 the wrapper takes 4 and 1 ``fakeram_256x64``.

The two benches that instantiate ``cj_ram_sp`` (``tb_pkt`` and ``tb_pob``)
can also run on the macro tiling. With ``CJ_VERILATOR_FLAGS`` set to
``-DCJ_SYNTH_MACROS``, ``rtl/cj_ram_tile.v`` and the four files of
``syn/models/`` (named one by one, because the runner does not expand
wildcards), every RAM wrapper in them takes its macros. ``unit_pkt`` and
the eight ``unit_pob`` tests can be run that way.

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
   * - ``cj_fcm_ing``, ``cj_pob_stage``, ``cj_prs_rxq`` RAMs, ``cj_prs_cmq``
       data areas
     - 512 x 64
     - 18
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
   * - ``cj_axc_gather`` group queue halves (``u_gq``)
     - 64 x 107
     - 8
     - ``fakeregfile_64x64``, 2 wide
     - 2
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
   * - ``cj_sch_order`` ``u_order_ram``
     - 256 x 21
     - 4
     - ``fakeregfile_128x64``, 2 words a row
     - 1


The slow C&M transmit ring is two banks of even and odd 64-bit words. A word
of input lands at any byte address, so it spans two neighbouring words, one
in each bank, and both parts are written in the same cycle through the byte
enables. This keeps one input word per cycle without a read-modify-write.

In all, the table adds up to 64 ``fakeram7_2048x39``, 286
``fakeregfile_128x64`` and 32 ``fakeregfile_64x64``. The remaining arrays
(page lists, container tables and small queues) stay in flops. The largest
of them are the eight segment entry queues of ``cj_prs_cmq`` (64 x 62 bits
each).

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
   * - ``cj_sch_order``
     - ``DEPTH_AW``, ``STAMP_W``
     - 8, 16
     - AxC order queue of one link and its close stamp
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

Only the full size is simulated. At ``LINKS`` below 4, Verilator reports the
unused bits of the missing links in ``cj_reg`` (``sch_gap_bad``, ``cm_go``
and the upper bits of the counter clearing address), which are expected.

APB bridge
----------

The APB slave ``cj_reg_apb`` runs on ``pclk`` and hands every access to the
access engine of ``cj_reg`` on ``clk`` over a four-phase request and
acknowledge. Four levels are synchronized, the request and the state of the
APB reset into ``clk`` and the acknowledge and the core's ready into
``pclk``. The request payload and the answer are not synchronized. They are
held stable whenever the other side may read them, and the constraints below
bound their path delay.

In this section ``rst_n`` and ``presetn`` are the resets at the ports of
``cj_reg``. At the top level they come from the reset synchronizers
``u_core_rst_sync`` and ``u_apb_rst_sync``, whose inputs are the ``rst_n``
and ``presetn`` pins.

.. list-table::
   :header-rows: 1

   * - Signal
     - Driven on
     - Reaches the other side through
     - Meaning
   * - ``apb_req``
     - ``pclk``
     - ``u_req_sync``
     - high from the start of an access until the APB side has its answer
   * - ``apb_write_q``, ``apb_addr_q``, ``apb_wdata_q``
     - ``pclk``
     - direct path, 51 bits
     - payload, written on the edge that raises ``apb_req``, no reset
   * - ``eng_ack``
     - ``clk``
     - ``u_core_sync``
     - high from the answer until the engine has seen ``apb_req`` low
   * - ``eng_rdata``, ``eng_err``
     - ``clk``
     - direct path, 33 bits
     - answer, written on the edge that raises ``eng_ack``, no reset
   * - ``eng_open`` (``core_ready``)
     - ``clk``
     - ``u_core_sync``
     - set once the counter clear has ended and the engine, idle and armed,
       sees the request low with the APB side out of reset, cleared by
       either reset
   * - ``presetn``
     - ``pclk``
     - ``u_apb_alive``, a reset synchronizer on ``clk`` whose output
       ``apb_alive_raw`` clears ``eng_open``, and then the second bit of
       ``u_req_sync`` (``apb_alive``)
     - APB side out of reset

An access runs in four steps:

1. The APB side takes a transfer in its SETUP phase. It starts the access when
   it sees ready high and the acknowledge low, and then writes the payload and
   raises ``apb_req`` on the same edge.
2. The engine takes a request once it has seen ``apb_req`` high on two
   ``clk`` edges in a row while it is armed, which means that it has seen
   ``apb_req`` low since the last request it took and since its counter clear
   ended. It copies the payload and executes the access. On the last edge it
   writes ``eng_rdata`` and ``eng_err`` and raises ``eng_ack``.
3. The APB side captures the answer once it has seen the acknowledge high on
   two ``pclk`` edges in a row, drives ``pready`` in the next cycle and
   lowers ``apb_req``.
4. The engine sees ``apb_req`` low, lowers ``eng_ack`` and is armed again.

Only a rising request starts an access, and only a rising acknowledge answers
one. A reset on either side can only lower these levels, so it never looks
like a request or an answer to the other side. The engine never takes the
same request twice, because it must see the request low between two
accesses. A transfer that arrives while the acknowledge of the previous access
is still high waits for it to fall. The acknowledge falls about three
``clk`` cycles after the APB side lowers the request, and the APB side sees
it low two ``pclk`` edges later. At 575 MHz and 100 MHz a back-to-back
transfer therefore starts in its ACCESS phase instead of its SETUP phase,
one ``pclk`` cycle later.

Core reset
~~~~~~~~~~

``rst_n`` clears the engine, ``eng_ack``, ``eng_open`` and the counter clear.
The answer registers ``eng_rdata`` and ``eng_err`` have no reset, so an answer
that was already given stays intact while its acknowledge crosses to ``pclk``.
They change only on the edge that raises ``eng_ack``.

An access that is waiting for the core completes on the first of two events
that the APB side sees. If it sees the acknowledge high on two edges in a
row, the core answered before the reset, the answer registers still hold
that answer, and the access returns it. If it sees ready low, the access
completes with ``PSLVERR`` and zero data. If ready is seen low on the edge
of the second acknowledge sample, the answer wins. Either outcome is
correct, so the order in which the two bits pass ``u_core_sync`` does not
matter. A request that the reset cut before its answer can never raise the
acknowledge, because the engine is not armed again until the clear has ended
and it has seen the request low. Ready stays low until then, and the APB side
lowers the request when it sees ready low. A slow ``pclk`` therefore only
delays the return of ready, and the bridge needs no lower bound on ``pclk``.

The two samples guard against a core reset that asserts just after the
``clk`` edge that raises ``eng_ack``. The clear then reaches ``eng_state``
while the answer registers capture, so they can hold a mix of old and new
bits, and ``eng_ack`` is a runt much shorter than a ``pclk`` period.
``u_core_sync`` passes such a runt on one edge at most, while a real
acknowledge stays high until the request falls. A runt therefore never
completes an access, which ends with ``PSLVERR`` once ready is seen low. The
second sample adds one ``pclk`` cycle to every access.

Once the APB side has seen ready high after its own reset, an access that
finds ready low is refused in its first access cycle.

APB reset
~~~~~~~~~

``presetn`` clears the APB side, including ``apb_req`` and ``u_core_sync``.
The payload flops have no reset, so a request still crossing to the core
meets the payload that came with it. The falling request is not an event for
the engine:

- A request that the engine has taken runs to its end. Its write takes effect,
  its acknowledge rises and falls once the engine sees the request low, and
  the answer is dropped.
- A request that is still in ``u_req_sync`` is taken or lost depending on what
  the synchronizer captured. Either way it runs once at most, with its own
  payload.

The engine waits for the second sample because an APB reset that asserts
just after the ``pclk`` edge that raises ``apb_req`` leaves a runt request
over payload registers that can hold a mix of old and new bits, and
``u_req_sync`` passes such a runt on one ``clk`` edge at most. The second
sample adds one ``clk`` cycle to every access.

``u_apb_alive`` is cleared by ``presetn`` and clears ``eng_open``
asynchronously, so ready is low before the APB side leaves reset whatever the
clock ratio. ``eng_open`` is set again only when ``apb_alive`` (the second
synchronizer of ``u_req_sync``) is high, the clear has ended, the engine is
armed and idle, and ``eng_req`` is low. A request raised before the APB reset
reaches ``eng_req`` no later than the second ``clk`` edge after the reset
asserts and is taken on the third at the latest. The second sample does not
move this bound, which is set by the last edge that can show the request.
``eng_open`` can rise no earlier than the fifth edge (two through
``u_apb_alive`` after the release, two through ``u_req_sync`` and one for the
flop itself). At that point the engine is either busy with the old request or
will never see it, so the APB side cannot start a new access, and change the
payload, while the old one is still open. One extra edge of delay on either
synchronizer leaves a margin of at least one edge. This count relies on the
APB reset lasting at least one ``pclk`` period, which ``cj_rst_sync``
guarantees at the top level.

After its reset the APB side holds every access (``pready`` low, nothing
refused except partial writes) until it has seen ready high, and it starts
one only when it also sees the acknowledge low. This is the wait of the first
access after an APB reset in the interface chapter. Ready high and acknowledge
low seen together can never be stale, because the core raises ready only
while the acknowledge is low and raises the acknowledge only for a request
that the APB side raised after it saw ready.

Interleavings
~~~~~~~~~~~~~

The table gives what one reset does to an access at each point, in the core
and on APB. With both resets, in either order, the core reset decides what
happens in the core. It clears ``u_req_sync`` and the engine, and the engine
arms again only after it has seen the request low, so an access that the
engine had not taken when the core reset asserted never runs. The accesses
that follow the resets are given in the interface chapter (Clocks and
resets) and in the register chapter (Resets).

.. list-table::
   :header-rows: 1

   * - Reset
     - Point of the access
     - In the core
     - On APB
   * - APB reset
     - idle, or the acknowledge still returning to zero
     - nothing runs
     - the next access is held until ready
   * - APB reset
     - request raised, not yet taken
     - runs once or not at all, with its own payload
     - no answer, the next access is held until ready
   * - APB reset
     - taken, executing, answered or answer crossing
     - runs to its end
     - answer dropped, the next access is held until ready
   * - core reset
     - idle, or the acknowledge still returning to zero
     - nothing runs
     - accesses refused until the clear ends
   * - core reset
     - request raised, not yet taken
     - never runs
     - ``PSLVERR`` with zero data
   * - core reset
     - taken or executing
     - cut, a write may or may not have taken effect
     - ``PSLVERR`` with zero data
   * - core reset
     - answered, acknowledge crossing
     - done
     - own answer, or ``PSLVERR`` with zero data
   * - both resets
     - not taken when the core reset asserts
     - never runs
     - no answer if the APB reset came first, otherwise as for the core
       reset
   * - both resets
     - taken when the core reset asserts
     - as for the core reset
     - no answer if the APB reset came first, otherwise as for the core
       reset

Path delays
~~~~~~~~~~~

The payload is written on the ``pclk`` edge that raises the request, and the
engine copies it no earlier than two ``clk`` edges after the first
synchronizer flop can capture the request. The answer is written on the
``clk`` edge that raises the acknowledge, and the APB side captures it no
earlier than three ``pclk`` edges after the first flop of ``u_core_sync`` can
capture the acknowledge. Both paths are constrained to one ``clk`` period
(1739 ps) from flop to flop, without clock latency and without a hold check,
which leaves margin at any ``pclk`` up to the ``clk`` frequency. Only the
inputs of the synchronizers are false paths.

Untimed reset paths
~~~~~~~~~~~~~~~~~~~

The constraints time the release of every reset but not its assertion. The
reset pins at the top level, the inputs of the synchronizers and the clear of
``u_apb_alive`` are false paths, and the recovery and removal checks cover
only the release. The bridge relies on three assertion paths being short,
and we take these as assumptions of the design:

- The core reset reaches ``eng_ack`` and the flops that feed the answer
  registers (``eng_state``, ``eng_result`` and ``eng_fail``) within much
  less than one ``pclk`` period of each other. A core reset that leaves a
  mix in the answer registers then leaves a runt on ``eng_ack`` shorter than
  a ``pclk`` period, which the two samples reject.
- The path from ``presetn`` through the clear of ``u_apb_alive`` and the
  clear of ``eng_open`` to the input of ``u_core_sync`` ends before the first
  ``pclk`` edge after ``presetn`` is released. At the top level that edge
  comes at least two ``pclk`` periods after ``presetn`` asserts. A longer
  path lets ``u_core_sync`` pass a stale ready, and the APB side could then
  start a new access, and change the payload, while the engine still runs
  the old one.
- The path from the ``rst_n`` pin through ``u_core_rst_sync``, the buffered
  core reset net and the clear of ``eng_open`` to the input of
  ``u_core_sync`` is short against a ``pclk`` period. The window of the
  register chapter (Resets) is counted from the end of this path, so its
  length only moves the window.

Each of them runs through a synchronizer flop, one buffered reset net and at
most two more flops with their wires. The core reset net must meet the
recovery check within one ``clk`` period, and the APB reset drives only the
few flops of the APB side and ``u_apb_alive``, so in a laid-out block these
paths take a small part of a ``pclk`` period at 100 MHz. No check measures
them, and a faster ``pclk`` leaves less room.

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
     - false paths into the bridge synchronizers and the clear of
       ``u_apb_alive``, 1739 ps maximum delay without clock latency and
       without hold check on the bridge payload and answer, every other path
       timed as between related clocks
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
``timing_wc.tcl`` reports any port of a unit that lacks one. Read in OpenSTA
against a netlist of the ``cj_roe_top`` ports alone, the SDC gives both
delays to all 1,283 ports other than ``clk`` and ``pclk``. When a unit is
built alone, its reset ports come from those pipes and are timed like data
inputs.

The release of reset at the flops is timed with recovery and removal checks
wherever the reset nets are buffered:

- ``sta_wc.tcl`` and ``sta_hier.tcl`` time the netlist straight out of
  yosys, whose reset nets are not buffered yet, and leave the checks off.
- ``timing_wc.tcl`` turns them on after ``repair_design`` has buffered the
  reset nets like any other net. It reports recovery at WC and removal at WC
  and BC, and stops with an error when a design has no recovery or no
  removal path.
- ``layout_summary.tcl`` turns them on for the routed design and reports
  recovery and removal at each corner. Negative slack on either fails the
  layout, as for setup and hold.

The APB side meets the core in ``cj_reg`` only, through the three synchronized
levels, the reset synchronizer ``u_apb_alive`` and the payload and answer
paths of the bridge. The inputs of the synchronizers and the clear of
``u_apb_alive`` are false paths, and the payload and answer paths have a
maximum delay of one ``clk`` period (see `APB bridge`_). The SDC finds these
flops by name with patterns that match both ``cj_reg`` built alone and
``cj_roe_top``, and it stops with an error when a pattern matches nothing in
either design. OpenSTA has no ``-datapath_only``, so
``set_max_delay -ignore_clock_latency`` and a ``set_false_path -hold`` stand
for it. Every other path between the two clocks is timed as if the clocks
were related, so a new crossing shows up as a violation. On the netlist of
``synth-cj_reg`` the SDC finds the 51 payload and 33 answer flops (it prints
both counts), and the paths into the 51 ``eng_*`` copies and the 33 ``apb_*``
copies are the only ones timed between the two clocks. Units built without
``pclk`` skip these constraints, and the block netlist leaves them out with a
warning while ``cj_reg`` is still a black box.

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
passes 20 GB in its technology mapping), so ``make synth``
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

* The WC and BC libraries as two corners, the technology, cell and macro
  LEFs and the netlist are read with ``constraint.sdc``.
* A floorplan is made at 40 % utilization, with the flow's don't-use cells.
* ``repair_design -pre_placement`` inserts buffers for slew, capacitance and
  a fanout limit of 16.
* Setup at 1739 ps and recovery are read at WC, removal at WC and BC, and
  hold at BC, all from the repaired netlist.

Nothing is placed, so wires carry no parasitics and every net is timed on
its pin loads. No buffer is put right at a port, because the flow does that
with ``buffer_ports`` only at global placement. The fanout limit stands in
for the wire load of a high-fanout net. Clocks are ideal, so the hold and
removal figures leave out the clock tree, which only the layout summary
includes. The figures are therefore optimistic for long wires and
pessimistic for paths that sizing alone would fix.

``repair_timing`` can follow with ``TIMING_REPAIR=1`` (on
``TIMING_TNS_PERCENT`` of the failing endpoints). It is off by default,
because on a unit with thousands of failing endpoints it does not finish its
first pass in reasonable time.

Each unit gets its reports in ``build/syn/<unit>/``:

- ``timing_summary.rpt`` with the RTL revision, cells, area, macros, WC
  WNS per clock and overall, TNS, failing endpoints, the worst recovery
  slack at WC, removal slack at WC and BC and hold slack at BC, ports
  without both delays and the ten worst paths;
- ``timing_failing.rpt`` with every failing endpoint, grouped by start
  register and end module, and the cause of the worst path of each group;
- ``timing_paths.rpt``, ``timing_check_setup.rpt``, ``timing_drv.rpt`` and
  ``timing_constraints.sdc`` with the full paths, the ``check_setup``
  findings, the remaining design rule violators and the constraints as
  OpenSTA holds them, and the repaired design in ``timing_wc.odb``.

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

Reading the timing
------------------

Setup is read at the WC corner (SS, 0.63 V, 100 C) with ideal clocks, and
every area includes the macros. The figures are kept with the measured
results in the README, each with the target that measured it.

The netlist of ``make -C syn synth-<unit>`` is timed in OpenSTA with no wires
and no buffering, where a decoded address or an enable that drives thousands
of pins fails by several nanoseconds (``init_done`` into the flow counter
RAM in ``cj_reg``, ``tbl_addr_q`` into the guard and gap tables in
``cj_sch``, ``gflow_s2`` of ``u_flow`` in ``cj_prs``). Buffering repairs all
three, so that stage is read for size only. ``make -C syn timing-<unit>``
gives the figure we hold against the 1739 ps period. ``TIMING_UNITS=<unit>
SYNTH_UNITS=<unit>`` builds a unit below the four large ones as its own top
from the same ``config.mk`` and SDC. ``cj_link`` needs 6 to 9 GB and about
two hours to synthesize, the shared units 0.3 to 1.5 GB.

A unit built alone carries the port budget on every port, so a port path of
a unit run may not exist inside the block, and a path across units is not
seen. The paths that sit closest to the period are:

- the input paths of ``cj_link`` from ``reg_act_bank`` into the builder
  timeline and the fast C&M egress policer, and from ``prs_cm_seq`` into
  the slow C&M transmitter, each 26 to 30 cells behind a 30 % input delay.
  The timeline registers the start ToD, BFN and HFN of the active bank
  before its compares, the builder and tracker copy T, B, L and the ingress
  enable of both banks into flops (``a_cfg_copy`` and ``a_gen_cfg_copy``
  compare each copy with its field), the policer forms its fill for both
  banks and selects the bank last, and the transmitter registers the
  sequence number at the first word of a segment. Only a commit that
  changes the start time while the timeline is armed, or a scalar write to
  the pending bank, is seen one cycle later;
- the input port ``prs_cm_count`` of ``cj_link`` into the segment length and
  abort registers of the slow C&M transmitter head (``el_bytes``,
  ``el_lbits``, ``el_abort``), 30 cells behind a 30 % input delay, which is
  the only failing group of ``cj_link``;
- the format stage of each scheduler engine (``a_first_s1`` into
  ``crc_s2``);
- the packetizer writer stage into the link RAMs of ``u_page``;
- the gather's next-close search into the group queue ``u_gq``.

The scheduler registers its table bus (``tbl_addr_q``) and keeps the queue
tails and buckets behind ``cj_ram_dp``. The table address fans out to
several thousand flop enables and macro write masks, which buffering
repairs.

Pipelining for timing
---------------------

The stages below keep the paths above within the 1739 ps period.

Requeue, drain and gap stages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler keeps ``back_valid`` out of the queue update and splits the
gap check:

- Each engine moves a frame to requeue from its slot into a requeue register
  and offers it to the queue from there. The register takes the next frame
  only once it is empty, so a failed port hands back its two frames in four
  cycles. The register counts among the frames the engine holds, so the link
  stays blocked until it is empty.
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

None of these stages touches the take or the path of an AxC packet, so the
close-to-port depth D stays at 48 cycles.

Receive CRC and link inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receive buffer of each parser port takes every beat into the CRC as
eight bytes, with the lanes above the byte count set to zero. Zero bytes
after the end of a frame multiply the register by a fixed matrix, so a frame
is good when the register equals the CRC residue carried through its missing
lanes. That value is picked by the byte count of the last beat one stage
ahead. The update is one XOR tree of constant rows for the register and one
for the data, and the rows come from the constant functions in
``rtl/include/cj_crc32_rows.vh``. ``unit_crc32_rows`` compares the rows with
the byte-serial ``cj_crc32_d64`` on 5,000 random words and byte counts, and
judges 1,000 good and 1,000 corrupted frames of 5 to 124 bytes.

The rows are written out rather than taken from ``cj_crc32_d64`` with its
data or register input tied to zero. The hierarchical synthesis keeps every
module whole, so constants at its ports would not reach its logic, and both
copies would have the size of the full module.

The link inputs are registered where they would otherwise start a deep path:

- ``cj_fcm_ing`` registers ``fci_valid``, ``fci_data``, ``fci_last`` and
  ``fci_error``, and delays ``trk_bank`` with them, so a frame is policed on
  the bank of its data. A fast C&M frame reaches the packetizer one cycle
  later, and the interface chapter gives no latency for this path.
- ``cj_fcm_egr`` checks the FCS with the CRC rows as the receive buffer does,
  so the path from the FIFO RAM output has no byte-count select.
- ``cj_hdlc_ing``, ``cj_axc_gather`` and ``cj_fcm_egr`` copy the scalar
  fields they use (bit order, segment size and frame limit, IQ bytes and
  N_bf, policer rate and burst) of both banks into flops. The bank of the
  data still picks the copy in its own cycle. Only a scalar write reaches
  these units one cycle later, and writes go to the pending bank, which no
  data uses until a commit completes.

Packetizer lookup, gather cut and guard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Packetizer writer. The writer reads the mode, length, current page and
  bank of its word's flow, the flow's enable and page cap in both banks and
  its page count in the cycle the word is loaded into the writer stage, into
  the ``_s1`` copies of ``cj_pkt_wr``, so the page decision starts from
  flops without an added cycle. A same-flow word ahead is forwarded, a page
  allocated or freed while the word waits corrects the page count copy
  (``pg_freed`` from ``cj_pkt_page``), and a flow table word 0 write
  corrects the enable and cap copies (``ft_word0_*`` from ``cj_pkt_ftab``).
  ``cj_pkt_sva`` checks every copy against its field while a word is in the
  stage (``a_look_*``). Synthesis of ``cj_pkt`` alone peaks at 6.6 GB.
- Gather grid keeper. The keeper that carries the packet grid across a
  resynchronization reduces the frame distance modulo N_bf two bits per
  cycle. Four bits per cycle, as four chained conditional subtracts, do not
  fit the period into ``axg_acc``. At a live bank change that keeps the
  origin the restart frame follows the last one counted, so no distance is
  reduced, and the walk visits only the pairs that hold a changed container.
  The kept bit of each container (``axg_cfg_same``) and the pairs to visit
  are registered from the table flops ahead of the restart, and the cut
  reads only the keeper's hold mask when it picks packets to flush. The worst paths of the gather run from
  the word queue count through the group queue pop into ``u_gq`` and the
  keeper's frame registers.
- Fast C&M egress. ``cj_fcm_egr`` registers the parser's beat before the
  policer and the FIFO count. Without the stage, the path from the parser's
  dispatcher through the beat count into ``fe_used`` and ``pol_tokens``
  met each unit's port budget but missed the period by 30.6 ps in the
  assembled block. The input is ready in every cycle after reset, so the
  stage needs no stall.
- Gather cut. The four-way and eight-way minimums of the next-close search
  are balanced trees of two-way minimums, and the keep count has one
  subtractor per stuffing source, so the distance compare drives only the
  last mux into ``axg_keep_z``.
- Guard. Each port keeps its own copy of every link's due, masked with the
  next values of the link-port and shed registers, so the copy equals the
  masked due in every cycle. The minimum over four links is a tree of pairs
  and the slack add saturates on its carry. ``a_port_due`` in the scheduler
  checker compares each copy with the masked due. The product of N_bf and
  BF_CYCLES of the gap check is formed from two byte halves over two
  cycles, so the gap result settles one cycle later at most. In
  ``unit_sch_gap`` every result settles within 48 cycles of a table write,
  inside the 64 cycles of the register chapter.
- Slow C&M transmitter. The held-frame count of the egress stop is an adder
  tree, and the unit is split into ``cj_hdlc_egr``, ``cj_hdlc_tx_head`` and
  ``cj_hdlc_tx_ring``, which costs about 600 cells of hierarchy. The
  sequence number from the parser is only registered at the first word,
  with the five low bits of its distance to the head, and the 31-bit
  distance and comparisons are formed from that register in the next
  cycle, which the judgement already spent waiting for the place compare.
  The worst path of the unit alone is the head decode, ``rs_emap`` into
  ``dc_adv`` (40 levels).
- Slow C&M input queues. Most of the cells of ``cj_prs`` are the eight
  segment entry queues in flops, and it holds 44 ``fakeregfile_128x64``.
  The worst path is the dispatcher output into the entry queues (29
  levels).

The close-order pick replaces the two AxC groups of ``cj_sch_pick``. The
stamp subtracts of the six link pairs end in flops in ``cj_sch``, one stage
ahead of the pick, so the port stage of the pick sees only AND-OR terms
over six age bits and four state bits in place of the 32-bit round-robin
search of two AxC groups. The order RAM is read only to reload the head
register, and its read data ends in that register. The engines carry a
16-bit stamp per frame slot, which adds a mux from the four head registers
to their take inputs.

Layout
------

``make -C syn pnr-<name>`` runs the flow to the end for one entry of
``PNR_UNITS``, and ``make -C syn layout-summary-<name>`` then reads the
finished layout (``SYN_BUILD`` may point at a layout built elsewhere, and
``SUMMARY_DIR`` takes the summary and its log). The summary gives cells,
area, macros, setup and hold WNS and TNS at WC and BC of the routed design
with the extracted parasitics, the worst recovery and removal slack at each
corner on their own (the setup and hold figures include them), the flow's
own worst slacks, routed nets and router DRC violations. A layout passes
when every signal net with two or more pins has wires in ``6_final.odb``,
the router reports no DRC violation, no corner has negative setup, hold,
recovery or removal slack, and every port other than a clock has both a
minimum and a maximum delay in the constraints as OpenSTA holds them. A
missing report, report section or metric, or a corner without a recovery or
removal path, writes no summary and fails. A layout that misses a
requirement gets its summary with the reasons on its last line, and the
target fails. The supply ports
``VDD`` and ``VSS`` of the power grid are left out of the port check.

Hold is repaired with a 20 ps margin (``HOLD_SLACK_MARGIN``), because a
repair that reached zero at WC left fast-corner paths a few picoseconds
short after routing. A unit laid out alone sees its inputs 40 ps after an
ideal clock while its flops sit behind about 200 ps of clock tree at WC, so
every registered input needs a hold chain, and a small unit with wide inputs
passes the resizer's default cap of 20 % new buffers. ``hold_buffers.tcl``
lifts that cap. A unit whose pins do not fit around the die at 40 %
utilization gets its own ``<name>_UTILIZATION`` (``cj_trk`` 12 %).

Pin placement fits at ``CORE_UTILIZATION`` 40 for every unit of
``PNR_UNITS``. ``cj_prs`` whole does not, because its 9,863 pins need a die
perimeter of 947 um. A layout of ``cj_hdlc_egr`` takes about four hours on
two cores, most of it in detailed routing at a peak of about 10 GB, and the
other pieces one to one and a half hours.

Hierarchical block netlist
--------------------------

``make -C syn synth-top-hier`` builds the block from unit netlists instead of
one synthesis of the top level:

* The top level is synthesized with ``cj_link``, ``cj_sch``, ``cj_prs`` and
  ``cj_reg`` as black boxes, flat and only up to the yosys netlist, because
  the flow's hierarchy cost pass and its database both stop on a black box.
  What is left is the two reset synchronizers.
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
and fails. The timing is before buffering, as in the unit runs of
``make synth``.

Netlist simulation
------------------

``make -C syn netlist-sim`` runs ``dv/unit/hdlc/tb_hdlc_egr_gl.sv`` in
Icarus Verilog twice, first on the RTL of ``cj_hdlc_egr`` with
``CJ_SYNTH_MACROS`` and the macro models of ``syn/models/``, then on the
synthesized netlist (``NETLIST_SIM_NETLIST``, by default the yosys netlist in
``build/syn/cj_hdlc_egr``) with the ASAP7 TT cell models, which hold the cell
functions of every corner. The simulation is functional, without delays or
timing checks:

- every flop starts unknown, every input is unknown for the first four
  cycles of reset, and the macros start with random words
  (``+cj_ram_random``);
- twelve frames of one to five 64-byte segments are sent, some ending off a
  byte boundary, with the second and third segments of one frame swapped,
  and the builder takes one byte in six cycles on average;
- a bit-serial decoder in the bench checks every frame on the line against
  its body and FCS, and ``hdo_cm_ready``, ``hdo_ev`` and every taken
  ``hdo_byte`` must be known in every cycle after reset;
- Icarus runs with ``-Wportbind`` and the target fails on a dangling input
  port, and a watchdog fails the run when a word is not taken in 20,000
  cycles or the run passes 1,000,000.

``bld_run`` stays high from the fourth cycle of reset, so the egress stop is
not covered, nor are loss, duplicates, aborts or a reset inside a frame.
The block checks take one unit netlist at a time, because the whole block
netlist does not build in 10 GB in Icarus and would need about 45 GB in
Verilator (about 16 KB per cell). ``syn/assemble_sim.py`` puts the chosen
unit netlists under the top-level shell and leaves the other units as RTL.
The ``cj_link`` netlist is built with LINK 0, so it stands for link 0 only
and links 1 to 3 stay RTL.

- ``netlist-sim-reset-<unit>`` runs ``dv/tb/tb_top_reset_gl.sv`` in Icarus
  with the TT cell models and their UDPs, timing removed by
  ``syn/strip_cell_timing.py``. Every flop starts unknown, both resets are
  held for 40 cycles with idle inputs, and for 600 cycles after they end
  ``fo_valid``, ``fco_valid``, ``tx_tvalid``, ``rx_tready``, ``irq``,
  ``pready`` and ``pslverr`` must be known, and the data of a stream
  whenever its valid is high.
- ``netlist-sim-loopback`` builds ``tb_top`` in Verilator with the units of
  ``NETLIST_SIM_LOOPBACK_UNITS`` (``cj_prs`` by default) as netlists and
  runs ``loopback`` with its pcap check. The three UDPs of the cells are
  replaced by two-state processes, so this run sees no unknowns. The build
  takes about 45 minutes.

An unknown that crosses into an RTL neighbour can be hidden in these mixes,
because an unknown ``if`` condition in RTL takes the else branch.

A lane index that wraps past its word is undefined in Verilog, and Verilator,
Icarus and yosys each resolve it differently. The ring write of the
transmitter (``cj_hdlc_tx_ring``) therefore holds the lane difference in a
3-bit variable (``wr_from``). Only this bench, on Icarus and the netlist,
shows such a fault.

Document checks
---------------

The register table ``rtl/include/cj_regs.tsv`` is the one source of the C
header ``sw/cj_roe_regs.h``, the RTL register map ``rtl/include/cj_regmap.vh``
and the testbench constants ``dv/tb/cj_tb_regs.svh``.
``dv/scripts/gen_regs.py`` writes all three, and ``make regs`` runs it in
place. ``make lint-docs``, part of ``make lint``, regenerates them into
``build/regs`` and fails on any difference with the committed files. It then
compares the table with the register chapter in both directions:

- window bases and the link window stride;
- names and offsets of the global registers and of the link window;
- names and numbers of the scalar words;
- IRQ_STATUS and STATUS bits by name;
- refusal codes, per-flow counter codes, link and port counter numbers;
- bit ranges of every register, scalar word and table word whose chapter
  entry starts its fields with bit ranges;
- every constant that ``rtl/include/cj_defs.vh`` shares with the table
  (counter numbers, map classes, flow numbers, sizes).

``check_top_ports.py`` resolves the port list of ``cj_roe_top`` with the
localparams of its include files and compares name, direction and total
width with the port table of the interface chapter in both directions. A
table row, header line or port declaration that a script cannot read fails
the check.

The checks do not cover the access and reset columns, the address macros of
the C header, the table sizes, rules and fields given in prose (the MAC
words, the sync word, the MASK words and entries that say "same layout"),
and the address arithmetic that the testbench writes inline.

What the flow does not cover
----------------------------

* The whole top level in one synthesis run, which does not fit a 24 GB
  machine. Block figures come from the units and the hierarchical netlist.
* A layout of ``cj_link``, ``cj_sch``, ``cj_prs`` or ``cj_reg`` whole.
  Every one of them is well over 40,000 cells, so ``make pnr`` lays out
  the pieces that fit at full size (``PNR_UNITS``).
* Setup and recovery at BC, hold at WC and the clock tree for the unit
  netlists. ``make timing`` reads setup and recovery at WC, removal at WC
  and BC and hold at BC with ideal clocks, and only the layout summary reads
  every check at both corners.
* Simulation of the netlist of any unit other than ``cj_hdlc_egr``, and of
  the top level.
