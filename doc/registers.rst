Registers
=========

Software reaches the block through one APB4 slave with an 18-bit byte address
and 32-bit data. Every register, table word and counter lives in the core clock
domain. The APB side only carries one access at a time across the clock
boundary, so an APB reset alone never loses configuration.

The address space has a global window and one window per link.

.. list-table::
   :header-rows: 1

   * - Window
     - Base
     - Contents
   * - Global
     - ``0x00000``
     - identification, interrupts, global configuration, port status
   * - Port counters
     - ``0x00100``
     - 12 counters per port, port ``p`` at ``0x00100 + 0x40 * p``
   * - Link ``L``
     - ``0x10000 + 0x4000 * L``
     - scalar configuration, commit, status, tables, counters

``paddr[1:0]`` is ignored, so every access is a whole word. Unless stated
otherwise, reserved bits read as zero and every register resets to zero.

Every address, field and counter number of this chapter is a row of
``rtl/include/cj_regs.tsv``, so a new register, field or counter is added as
a row there (a counter or class also gets its line in ``cj_defs.vh``),
followed by ``make regs`` and its description here, and ``make lint`` fails
until all of them agree.

Access rules
------------

The APB side hands the address and data of every access to the core, and
``pready`` stays low until the core answers. The one exception is a write
with ``pstrb`` other than ``4'hF``, which the APB side refuses itself in its
first access cycle, whatever the state of the core and also while it holds
accesses after an APB reset. Such a write never reaches the core. An access
completes with ``PSLVERR`` in these cases, and then changes nothing and
returns zero read data:

- a write with ``pstrb`` other than ``4'hF`` (registers and table words are
  written whole, there is no byte write);
- an address that is not listed in this chapter;
- a write to a read-only register or counter;
- a write to the scalar words or tables of a link whose commit is in
  progress (``STATUS.BUSY`` set);
- any access while the core is in reset or clearing its counters (see
  `Resets`_).

A read of the write-only ``COMMIT`` register returns zero without error. The
protection attributes ``pprot`` are not checked.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ID
     - RO
     - ``0x434A5245``
     - block identifier
   * - ``0x004``
     - VERSION
     - RO
     - ``0x00010000``
     - [31:16] major, [15:0] minor
   * - ``0x008``
     - SCRATCH
     - RW
     - 0
     - free for software
   * - ``0x00C``
     - GSTATUS
     - RO
     - 0
     - [3:0] egress timeline running, one bit per link; [5:4] port failed
   * - ``0x010``
     - IRQ_STATUS
     - W1C
     - 0
     - see `Interrupts`_
   * - ``0x014``
     - IRQ_ENABLE
     - RW
     - 0
     - same layout as IRQ_STATUS
   * - ``0x040``
     - PORT_CTRL
     - RW
     - 0
     - [1:0] port enable; [3:2] restore a failed port, write 1, reads 0
   * - ``0x044``
     - PORT_STALL
     - RW
     - 0
     - [23:0] ``tready`` stall limit inside a frame, core cycles
   * - ``0x048``
     - PORT0_RATE
     - RW
     - 0
     - [15:0] wire cycles per 8 bytes of port 0, 8.8 fixed point
   * - ``0x04C``
     - PORT1_RATE
     - RW
     - 0
     - [15:0] same for port 1
   * - ``0x050``
     - SHED
     - RW
     - 0
     - [3:0] links shed when port 0 fails; [7:4] when port 1 fails
   * - ``0x054``
     - BF_CYCLES
     - RW
     - 0
     - [15:0] core cycles per basic frame, 8.8 fixed point
   * - ``0x058``
     - REORDER
     - RW
     - 0
     - [23:0] slow C&M reorder wait, core cycles
   * - ``0x05C``
     - GUARD
     - RW
     - 0
     - [7:0] allowed AxC wait A of the guard band, core cycles; [31:8]
       hold what is written and are not used
   * - ``0x060``
     - PORT_STATUS
     - RO
     - 0
     - [1:0] port failed (a failure declared and not yet restored; a
       disabled port is not failed); [7:4] port now carrying link ``L``
       (bit ``4+L``)

The eight words from ``0x040`` to ``0x05C`` form the global configuration
vector (word ``i`` is bits ``[32i+31:32i]``). The restore bits of PORT_CTRL
are high for exactly one core cycle after the write and then clear
themselves.

Interrupts
----------

IRQ_STATUS bits are sticky. A bit is set by its event and cleared by writing 1
to it; an event in the same cycle as the clear wins, so no event is lost. The
``irq`` output is the registered OR of ``IRQ_STATUS & IRQ_ENABLE`` in the core
clock domain.

A status bit is set in the cycle after its event and ``irq`` follows one core
cycle later. A write to IRQ_STATUS or IRQ_ENABLE takes effect in the core
before the access completes on APB, so ``irq`` already shows it then. A
refused commit sets COMMIT_REF before its COMMIT write completes. With the
cause enabled, ``irq`` rises within these bounds of the input that causes the
event:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Event
     - Bound (core cycles)
     - Counted from
   * - received frame dropped (PORT_ERR)
     - 64
     - last beat of the frame
   * - fast C&M frame with ``fci_error`` (LINK_ERR)
     - 64
     - last byte of the frame
   * - port failure on ``eth_link_up`` (FAILOVER)
     - 64
     - first cycle with the input low
   * - per-flow event of a received packet of up to 256 bytes (FLOW_ERR)
     - 200
     - last beat of the packet
   * - commit of a link whose ingress and egress are idle (COMMIT_DONE)
     - 16
     - completion of the COMMIT write

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Name
     - Set by
   * - [3:0]
     - LINK_ERR
     - an event of link ``L`` counted in a link counter, except the frame and
       hyperframe counts (HDI_FRAMES, FCI_FRAMES, FCO_FRAMES, HDO_FRAMES,
       BLD_HF, TRK_HF) and CMT_REFUSED
   * - [7:4]
     - COMMIT_REF
     - a refused commit of link ``L``
   * - [11:8]
     - COMMIT_DONE
     - a completed commit of link ``L`` (the bank switch)
   * - [13:12]
     - PORT_ERR
     - RX_CRC, RX_MAC_ERR, RX_UNKNOWN, RX_OVERFLOW, RX_BAD_HDR or TX_ABORT on
       port ``p``
   * - [15:14]
     - FAILOVER
     - a FAILOVER event on port ``p``
   * - [19:16]
     - FLOW_ERR
     - a per-flow event of link ``L`` with any code except TX_PKTS and RX_PKTS

Link window
-----------

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 58

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0x0000``
     - scalar words
     - RW
     - 32 words of the pending bank, see `Scalar words`_
   * - ``0x0080``
     - COMMIT
     - WO
     - [11:0] BFN and [23:16] HFN of the activation label; [31] GO
   * - ``0x0084``
     - STATUS
     - RO
     - see below
   * - ``0x0088``
     - TOD_NS
     - RO
     - nanoseconds of ``tod`` captured at the last ingress hyperframe start
   * - ``0x008C``
     - TOD_S
     - RO
     - its seconds, frozen by the last TOD_NS read of this link
   * - ``0x0090``
     - TOD_HF
     - RO
     - [19:0] its hyperframe label, frozen by the last TOD_NS read
   * - ``0x0094``
     - ING_HF
     - RO
     - [19:0] current ingress hyperframe label
   * - ``0x0098``
     - EGR_HF
     - RO
     - [19:0] current egress hyperframe label
   * - ``0x0400``
     - MAP
     - RW
     - 256 subchannel map entries
   * - ``0x0800``
     - AXC
     - RW
     - 32 containers of 4 words
   * - ``0x0C00``
     - MASK
     - RW
     - 32 method 3 stuffing masks of 8 words
   * - ``0x1000``
     - FLOW
     - RW
     - 36 flows of 8 words
   * - ``0x1800``
     - RXMAP
     - RW
     - 64 received flow_id entries
   * - ``0x2000``
     - FLOW_CNT
     - RO
     - 36 flows of 16 counters, flow ``f`` code ``c`` at ``0x2000 + 64f + 4c``
   * - ``0x3000``
     - LINK_CNT
     - RO
     - 24 link counters, counter ``i`` at ``0x3000 + 4i``

Hyperframe labels are linear, ``BFN * 150 + HFN``, below 614400. To read a
consistent time-of-day capture, read TOD_NS first and then TOD_S and TOD_HF.

STATUS fields:

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Name
     - Meaning
   * - [0]
     - BUSY
     - a commit is in progress
   * - [1]
     - ACT_BANK
     - active bank; APB accesses go to the other one
   * - [2]
     - REFUSED
     - the last COMMIT with GO was refused; an accepted commit clears it
   * - [7:4]
     - REASON
     - reason of that refusal, see `Commit`_
   * - [8]
     - EGR_RUN
     - the egress timeline runs
   * - [9]
     - ING_BANK
     - bank the ingress tracker uses now
   * - [10]
     - EGR_BANK
     - bank the egress builder uses now

Scalar words
~~~~~~~~~~~~

Word ``i`` of the pending bank is at offset ``4i``. Words 26 to 31 are
reserved and hold what is written to them.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Word
     - Name
     - Fields
   * - 0
     - CTRL
     - [0] ingress (mapper) enable; [1] egress (demapper) enable; [2] timed
       egress start; [3] slow C&M MSB first; [4] primary port; [5] backup port
   * - 1
     - FMT
     - [2:0] B/8 − 1; [12:8] T/8, 1 to 20
   * - 2
     - NBF
     - [7:0] N_bf − 1; [25:16] D − 1
   * - 3
     - LAG
     - [7:0] control flow lag L in hyperframes
   * - 4
     - SCM
     - [10:0] P_cm in bytes; [31:16] longest slow C&M frame body in bytes
   * - 5
     - ETH
     - [15:0] RoE EtherType; [21:16] AxC data pkt_type
   * - 6, 7
     - LMAC
     - local MAC, [31:0] in word 6 and [47:32] in word 7 [15:0]
   * - 8, 9
     - PMAC
     - peer MAC, destination of sent frames, same layout
   * - 10, 11
     - FSA
     - fast C&M source address match, same layout
   * - 12, 13
     - FMASK
     - fast C&M source address mask, same layout
   * - 14
     - DELAY
     - local start delay in core cycles
   * - 15, 16
     - START_NS, START_S
     - timed start time of day
   * - 17
     - START_LABEL
     - [11:0] timed start BFN; [23:16] timed start HFN
   * - 18
     - FCM_POL_ING
     - [15:0] fast C&M policer rate toward Ethernet, 2^-16 bytes per cycle;
       [31:16] burst in bytes
   * - 19
     - FCM_POL_EGR
     - same toward the framer
   * - 20 to 24
     - SYNC
     - sync word, byte Y at bits [8(Y mod 4)+7:8(Y mod 4)] of word 20 + Y/4
   * - 25
     - BFN_INIT
     - [11:0] egress BFN in local mode before the first lock

Tables
~~~~~~

Table words are forwarded to the units that own them and always go to the
pending bank. A read returns the pending bank as well.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Table
     - Word
     - Fields
   * - MAP entry X
     - 0
     - [3:0] class (0 none, 1 sync, 2 HFN, 3 BFN low, 4 BFN high, 5 slow C&M,
       6 fast C&M, 7 VSD, 8 Ctrl_AxC); [8:4] first Y; [13:9] last Y
   * - AXC container c
     - 0
     - [0] enable; [1] method 3; [27:16] first bit in the IQ area
   * -
     - 1
     - [11:0] N_c, bits per basic frame; [23:16] packet phase in basic frames
   * -
     - 2
     - [3:0] method 1 block length, log2 of basic frames; [27:16] method 1
       trailing stuffing bits per block
   * -
     - 3
     - [5:0] method 3 stuffing sample bits
   * - MASK container c
     - 0 to 7
     - 256-bit per-basic-frame stuffing sample mask, bit ``32w + b`` in word
       ``w`` bit ``b``
   * - FLOW flow f
     - 0
     - [0] enable; [1] T (timestamp); [7:2] flow_id sent; [16:8] page cap
   * -
     - 1
     - [30:0] first sequence number
   * -
     - 2
     - [15:0] guaranteed rate, bytes per 256 cycles; [31:16] bucket depth,
       bytes. The scheduler uses them for flows 32 to 35 only
   * -
     - 3
     - [15:0] maximum wait, cycles
   * -
     - 4
     - [15:0] ring base, byte address, 8-byte aligned
   * -
     - 5
     - [7:0] K_hf, hyperframes per packet (control flows); [26:16] segment
       bytes when one hyperframe spans packets
   * -
     - 6
     - [12:0] V, bytes per hyperframe (control flows); [23:16] hyperframe
       slots in the ring
   * - RXMAP entry i
     - 0
     - [5:0] local flow; [8] valid

A MAP entry covers bytes first Y to last Y of its control word. The tracker
reads the HFN, BFN low and BFN high bytes at first Y, and the builder writes
each of those values into every byte from first Y to last Y. Bits 7:4 of BFN
high are zero at egress.

Flows 0 to 31 are the AxC flows of containers 0 to 31, then VSD (32),
Ctrl_AxC (33), slow C&M (34) and fast C&M (35).

Banks
-----

Each link has two banks of scalar words and tables. ``STATUS.ACT_BANK`` names
the active bank, which the datapath uses. Every APB write and read of scalar
words and tables goes to the other bank, the pending bank. Software prepares
the pending bank and then writes COMMIT with GO and an activation label
``h``.

When a commit completes, the banks swap and the scalar words of the new active
bank are copied into the new pending bank, so software only rewrites the
scalar words that change. Tables are not copied. The pending table bank holds
what was last written to it, which is the configuration of two commits ago,
so a table changed in one commit must be written again before the next commit
if both banks are to agree.

After a core reset both banks are zero. For the first configuration software
writes the pending bank and commits. With ingress and egress not yet running
the commit completes at once.

Commit
------

A write to COMMIT with GO set starts the validation of the pending bank of
that link. The write completes once validation is done, about 620 core cycles
later, and STATUS then shows the outcome. A write without GO does nothing.

An accepted commit sets ``STATUS.BUSY`` and locks the pending bank. Writes to
its scalar words and tables complete with ``PSLVERR`` until the commit
completes. The commit completes when both of these hold:

- the ingress has reached ``h`` (ING_HF at or after ``h``), or ingress is
  disabled in the active bank;
- the egress has reached ``h + L`` (EGR_HF at or after ``(h + L) mod
  614400``), or the egress timeline does not run. ``L`` is the larger of the
  lags of the two banks.

"At or after" means ``(x − t) mod 614400`` below 307200. On completion the
active bank flips, BUSY falls in the same cycle, IRQ_STATUS.COMMIT_DONE is set
and the scalar copy described above is made. The flip follows the position
that satisfies the last condition by four core cycles. The units compare
positions against ``h`` on their own while BUSY is set, so the delay is not
seen at the datapath.

A refused commit sets STATUS.REFUSED and STATUS.REASON, sets
IRQ_STATUS.COMMIT_REF and counts LINK_CNT CMT_REFUSED. Nothing else changes.
The checks are made in the order of the table, and the first one that fails
gives the reason.

.. list-table::
   :header-rows: 1
   :widths: 6 12 16 66

   * - Code
     - Name
     - Checked when
     - Refused if
   * - 1
     - BUSY
     - always
     - a commit of this link is still in progress (BUSY stays set)
   * - 9
     - FORMAT
     - ingress or egress enabled
     - T/8 is 0 or above 20
   * - 3
     - BEATS
     - ingress or egress enabled
     - 16·(T/8) > 149·(B/8), more than 149 beats per basic frame
   * - 8
     - WINDOW
     - egress enabled
     - N_bf > D − 2
   * - 6
     - PAYLOAD
     - ingress or egress enabled
     - slow C&M flow enabled and P_cm outside 64 to 1500, or an enabled
       container with N_bf·N_c above 12000 bits
   * - 10
     - SCM_SEGS
     - ingress or egress enabled
     - slow C&M flow enabled and ceil(longest/P_cm)·P_cm above 2048, the
       reassembly places of a frame (longest is SCM [31:16])
   * - 7
     - SCM_TS
     - ingress or egress enabled
     - T set on the slow C&M flow
   * - 13
     - SCM_RATE
     - egress enabled
     - the MAP entries of slow C&M carry more than BF_CYCLES/4 bytes per
       hyperframe, counting bytes Y from first Y to last Y below T/8, which
       is above the 0.25 bytes per cycle of the transmit line
   * - 4
     - AXC
     - ingress or egress enabled
     - an enabled container with N_c = 0, ending beyond the IQ area
       (FIRST + N_c > 120·(T/8)), or overlapping another enabled container
   * - 5
     - RING
     - egress enabled
     - a ring ending beyond 64 KB, or two rings overlapping
   * - 11
     - PORT_GAP
     - ingress enabled
     - the port gap check below fails for the primary port of the pending
       bank
   * - 2
     - LABEL
     - always
     - HFN above 149, or ``h`` not ahead of ING_HF (ingress enabled in the
       active bank) or of EGR_HF (egress running)

Code 12 is not used. The enables named in the second column are those of the
pending bank, except for LABEL. "Ahead" means ``(h − x) mod 614400`` in 1 to 307199. An AxC ring
of an enabled container covers ``D·N_c`` bits from its ring base. A control
ring of VSD or Ctrl_AxC covers ``RING_HF·V`` bytes and counts only when its
flow is enabled with V and RING_HF both nonzero. The label check is made last
and repeated until ING_HF, EGR_HF and the egress run state stay unchanged
across it, so BUSY rises in the cycle after a comparison that saw ``h``
ahead. A unit must choose its bank for label ``h`` no earlier than the cycle
in which it presents ``h`` on its position output.

The LABEL check does not look at the playout window D, so it can accept a
commit after packets of ``h`` have arrived. The interface chapter gives the
software rule that avoids this, under configuration and commit.

Port gap check
~~~~~~~~~~~~~~

The check decides whether the AxC packets of a port always leave a gap long
enough for its longest non-AxC frame. For link L it looks at the primary port
P of L's pending bank and counts L with its pending bank and every other link
whose ingress bank (the active bank outside a commit, STATUS.ING_BANK) has
ingress enabled and primary port P, with that bank. The scheduler computes
the result and shows it to the commit logic, which refuses the commit with
PORT_GAP when it is set.

For a counted link with an enabled container, with packet length N (its
N_bf), BF = BF_CYCLES/256 and R = PORT_RATE of P divided by 256:

- its period is ``N * BF``;
- its run starts at ``a``, the lowest phase among its enabled containers;
- its run length is the largest, over its enabled containers i, of
  ``(phase_i - a) * BF + (floor(N * M_i / 64) + 7 * n_i + 4 * s_i) * R``,
  where ``n_i`` is the number of its enabled containers with a phase of at
  least ``phase_i``, ``M_i`` the sum of their N_c and ``s_i`` the number of
  them with ``N * N_c`` of 280 bits or less.

A packet of ``q = N * N_c`` bits above 280 bits (36 payload bytes or more)
takes ``ceil(q/64) + 6`` beats with header, FCS, preamble and gap, which is
at most ``floor(q/64) + 7``. A packet of 280 bits or less is padded to a
64-byte frame and takes 11 beats. The run length is therefore at least the
time at which the link's last packet of the period leaves when the port is
free at the start of the run.

The check passes when no counted link has an enabled container. Otherwise
it passes when all of these hold:

- every enabled container of a counted link has a phase below its N;
- every run length is at most its link's period;
- every enabled non-AxC flow of a counted link has a maximum wait (FLOW word
  3, in the same bank) of at least ``max(1, m) * P_0`` cycles, m being the
  number of enabled non-AxC flows of the counted links whose longest frame
  (below) has a port time above S;
- the free time ``F = P_0 - (sum of the run lengths)`` is at least
  ``k * max(G, 0)``.

``P_0`` is the shortest period among the counted links with an enabled
container, and k is the number of those links when they all have the same N,
or twice that number plus one when they do not. ``G = C_max - S``, S being
the guard slack of the scheduler chapter. With equal N each run is one arc of
the same circle, so the free time falls into at most k gaps. With different N
a window of ``P_0`` cycles holds at most two pieces of each run.

``C_max`` is the port time ``ceil((n + 20)/8) * R`` of the longest frame that
an enabled non-AxC flow of a counted link can send with the bank it is
counted with, n being the frame length in bytes with the FCS. It is zero when
no such flow can send a frame. The longest frame of each flow is:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Flow
     - Longest frame n, bytes
   * - slow C&M
     - ``29 + P_cm``
   * - VSD, Ctrl_AxC
     - ``max(64, 29 + p)``, where the payload p is ``min(K_hf * V, 1500)``
       when V is 1500 or less and ``min(SEG, V)`` when V is above 1500. No
       frame when p is 0.
   * - fast C&M
     - ``min(1518, B)``, B being the burst of FCM_POL_ING. No frame when B
       is below 64.

K_hf, SEG (the segment bytes) and V are FLOW words 5 and 6 of the flow. The
29 bytes are the RoE control header with its subtype and the FCS, and 64 is
the shortest frame after padding. The fast C&M term follows from the ingress
policer of the interface chapter, which admits no frame longer than its
burst.

The maximum wait grows with m because frames above S leave one per gap.
When several of them fall due together, the last one reaches a gap only m
periods later.

Example. Two links on port 0 with PORT_RATE 377 (R = 1.473), BF_CYCLES 38333
(BF = 149.74 cycles) and aligned framers. Each link has N_bf 28 and 32
containers of 75 bits (263-byte payloads, 57.4 cycles each) on 13
consecutive phases, three on each even phase and two on each odd one and on
the last. Link 0 uses phases 0 to 12 and link 1 phases 14 to 26, so an AxC
packet waits at most for two others of its own group (114.9 cycles). GUARD
is therefore 85 and S is 37. Each run is charged 1913.20 cycles (its last
group) against a period of 4192.67 cycles, so F is 366.27 cycles and k is 2.

.. list-table::
   :header-rows: 1
   :widths: 44 10 12 12 12 10

   * - Control flows of both links
     - n
     - C_max
     - G
     - k * max(G, 0)
     - Result
   * - P_cm 64, VSD and Ctrl_AxC with V 640 and K_hf 1, fast C&M burst 512
     - 669
     - 128.12
     - 91.12
     - 182.24
     - accepted
   * - the same with the VSD payload at 1143 bytes (V 1143)
     - 1172
     - 219.43
     - 182.43
     - 364.85
     - accepted
   * - the same with the VSD payload at 1144 bytes (V 1144)
     - 1173
     - 220.90
     - 183.90
     - 367.80
     - PORT_GAP
   * - the first row with VSD at V 2400, K_hf 1 and SEG 1500
     - 1529
     - 285.70
     - 248.70
     - 497.39
     - PORT_GAP

In the first row six flows exceed S (VSD, Ctrl_AxC and fast C&M of both
links), so every enabled non-AxC flow needs a maximum wait of at least
25,156.03 cycles. With 1518-byte fast C&M frames (a burst of 1518 or more)
this placement is refused at any GUARD the latency target allows.

The example counts each packet's wait by phase. Counted from the close
beats, as the interface chapter requires, the reverse order of the
consecutive phases makes the third packet of a group wait up to 154.4
cycles, so this placement misses the latency target at any GUARD
(``load_full``, 219 cycles at GUARD 85). It is kept as the worked case of the
check's arithmetic.

Placement rule
~~~~~~~~~~~~~~

Software places the containers of a port so that successive AxC closes of
the port are at least one packet's port time apart, and sets GUARD from the
close beats:

- with 32 containers and N_bf phases, container ``P*i mod 32`` goes on phase
  ``floor(P*i/32)``, P being an odd step that spreads the containers of one
  phase over the basic frame (13 at N_bf 28);
- the second link of the port starts half a packet period later;
- GUARD is ``floor(200 - W - t_beat)``, W being the longest wait of a packet
  behind the packets of its port that close before it and t_beat one beat
  interval of the framer.

Worked example. The load of the example above with this placement at N_bf
28 (P = 13). The containers of one phase are 122 bytes apart in the basic
frame, successive closes of a port are about 57.4 cycles apart, W is 2.6
cycles and t_beat 3.74 cycles, so GUARD is 193 and S is 145. Each run is
still charged 1913.20 cycles and F is 366.27 cycles. With 1,529-byte VSD
segments and 1,518-byte fast C&M frames G is 285.70 - 145 = 140.70, and two
gaps need 281.40 cycles, so the commit is accepted. ``load_full_long`` runs
this case and ``load_full_stagger`` the same placement with the short
control frames of the first row.

GUARD, PORT_RATE and BF_CYCLES are read by the check but are not checked
when they are written. Software changes them only while every link with the
port as its primary port has ingress disabled, and commits those links
again afterwards.

The result follows a table write or a bank flip within 64 core cycles, and a
change of scalar words or global configuration within 128. The commit logic
reads it 128 or more core cycles after it takes the COMMIT write, so a table
write just before COMMIT is always seen.

The check cannot see a commit of another link that is still in progress. It
counts such a link with its ingress bank until the ingress reaches the
activation label. Software therefore commits links that share a port one at
a time, starting a commit only when every earlier commit of a link on the
same port has completed.

Validation samples the result once its container scan has drained.

Validation does not compare the pending rings with those of the active bank
that are still draining, and does not check V against the subchannel map.
Software keeps a changed ring clear of the old rings.

Counters
--------

All counters are 32 bits, read-only, count from zero after a core reset and
wrap. Nothing else clears them.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Counter
     - Counts
   * - LINK_CNT ``i`` of link ``L``
     - event ``i`` of link ``L``, numbered as in the link counter table
       below, each adding one
   * - port counter ``i`` of port ``p``
     - receive events 0 to 6 from the parser, transmit events 7 to 11 from the
       scheduler; RX_BYTES and TX_BYTES add the frame length, the others add
       one
   * - FLOW_CNT flow ``f`` code ``c``
     - per-flow events of flow ``f`` with counter code ``c``

The per-flow counter codes are as follows. Every code counts T=0 and T=1
packets alike, except the two of sequence accounting, which a T=1 flow never
raises. A received packet counts only at the link and flow the parser gives
it, after the header, RXMAP and length checks have passed.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Code
     - Name
     - Counts
   * - 0
     - TX_PKTS
     - RoE packets of the flow that the packetizer hands to the scheduler,
       also when the frame is later dropped from the queue of a shed link
   * - 1
     - TX_DROP
     - packets of the flow dropped at the packetizer, counted at the link as
       PKT_NOPAGE, PKT_CAP or PKT_SHED (interface chapter, buffer limits and
       drops)
   * - 2
     - RX_PKTS
     - received RoE packets of the flow, T=0 and T=1
   * - 3
     - SEQ_GAP
     - T=0 packets whose sequence number is more than one ahead of the
       highest so far
   * - 4
     - OOO
     - T=0 packets whose sequence number is not ahead of the highest so far
   * - 5
     - DUP
     - playout writes whose first slot is already valid for its lap
   * - 6
     - LATE
     - packets behind the playout window
   * - 7
     - EARLY
     - packets beyond the playout window, of a disabled container, or before
       the window opens
   * - 8
     - LOST
     - positions (AxC) or hyperframes (VSD, Ctrl_AxC) played without data
   * - 9
     - ALIGN
     - received packets whose ``S`` bit or timestamp disagrees with their
       position

The link counters are numbered as follows. The rules that raise them are in
the interface chapter.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Index
     - Name
     - Counts
   * - 0
     - TRK_RESYNC
     - ingress beats whose sideband is not the expected next position, not
       counting beats that arrive while the tracker waits for offset 0 and X 0
   * - 1
     - TRK_HFN_ERR
     - received HFN bytes that differ from the HFN of their hyperframe
   * - 2
     - TRK_BFN_ERR
     - ingress hyperframe starts at which the received BFN differs from the
       count
   * - 3
     - HDI_FRAMES
     - slow C&M frames from the framer with a good FCS
   * - 4
     - HDI_CRC
     - slow C&M frames from the framer with a wrong FCS, or with 16 bits or
       fewer of body and FCS
   * - 5
     - HDI_ABORT
     - slow C&M frames from the framer aborted on the line, or cut off when
       a resynchronization or an input overflow flushes the HDLC input
   * - 6
     - HDI_LONG
     - slow C&M frames from the framer longer than the programmed maximum
   * - 7
     - FCI_FRAMES
     - fast C&M frames from the framer admitted toward Ethernet
   * - 8
     - FCI_ERROR
     - fast C&M frames from the framer dropped for ``fci_error``, a length
       above 1514 or below 14 bytes, or lack of room in the bridge
   * - 9
     - FCI_POLICE
     - fast C&M frames from the framer dropped by the FCM_POL_ING policer
   * - 10
     - PKT_NOPAGE
     - packets dropped because no page of the link's 256-page TX buffer was
       free when they asked for one
   * - 11
     - PKT_CAP
     - packets dropped because their flow held its page cap (FLOW word 0
       [16:8]) when they asked for a page
   * - 12
     - PKT_SHED
     - packets of a shed link dropped at the packetizer, and frames of a
       shed link dropped from the scheduler queue
   * - 13
     - FCO_FRAMES
     - fast C&M frames whose last byte is taken at ``fco``
   * - 14
     - FCO_CRC
     - fast C&M frames toward the framer with a wrong CRC-32 or shorter than
       5 bytes, which the ports cannot produce
   * - 15
     - FCO_POLICE
     - fast C&M frames toward the framer dropped for lack of FCM_POL_EGR
       tokens
   * - 16
     - FCO_OVERFLOW
     - fast C&M frames toward the framer dropped because 4 frames were queued
       or the 2048-byte FIFO had no room
   * - 17
     - HDO_FRAMES
     - slow C&M frames sent to the framer
   * - 18
     - HDO_REASM
     - slow C&M frames lost by reassembly, once per frame at the first
       discard or drop that loses it, the frames held when the egress
       timeline stops, and segments lost at a full input queue (interface
       chapter, slow C&M flow)
   * - 19
     - HDO_DUP
     - repeated slow C&M segments and late ones of frames already sent or
       dropped
   * - 20
     - BLD_UNDERRUN
     - egress beats taken while their basic frame was not assembled, each
       sent with every lane zero
   * - 21
     - BLD_HF
     - egress hyperframe starts, counted when the beat that holds the first
       byte of a hyperframe is taken
   * - 22
     - TRK_HF
     - ingress hyperframe starts while the link is live
   * - 23
     - CMT_REFUSED
     - refused commits of the link

The port counters are numbered as follows.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Index
     - Name
     - Counts
   * - 0
     - RX_FRAMES
     - received frames stored in the receive buffer, which are those not
       dropped as RX_OVERFLOW, RX_MAC_ERR or RX_CRC (frames later counted as
       RX_UNKNOWN or RX_BAD_HDR included)
   * - 1
     - RX_BYTES
     - bytes of the frames counted in RX_FRAMES, FCS included
   * - 2
     - RX_CRC
     - received frames dropped for a wrong CRC-32
   * - 3
     - RX_MAC_ERR
     - received frames dropped for ``rx_tuser``, a ``rx_tkeep`` fault or a
       length below 64 bytes
   * - 4
     - RX_UNKNOWN
     - received frames that no link matches as RoE (destination address
       and RoE EtherType of a link with egress enabled) and no link takes as
       fast C&M
   * - 5
     - RX_OVERFLOW
     - received frames dropped as too long or for lack of receive-buffer room
   * - 6
     - RX_BAD_HDR
     - received frames that match a link as RoE and fail a header check of
       the link they go to (see below)
   * - 7
     - TX_FRAMES
     - frames sent whole on the port
   * - 8
     - TX_BYTES
     - bytes of the frames counted in TX_FRAMES, FCS included
   * - 9
     - TX_ABORT
     - frames ended by a closing beat with ``tx_tuser`` high (interface
       chapter, Ethernet ports)
   * - 10
     - FAILOVER
     - failures of the port, counted when the failure is declared
   * - 11
     - TX_HELD
     - non-AxC frames taken by the port while at least one of the two guard
       conditions fails, after their flow's maximum wait (FLOW word 3)

A frame that matches a link as RoE goes to the lowest-numbered matching
link, and if it fails a header check there it is a bad header, whichever
check fails and whether or not another matching link would take it. The
checks are:

- ``ver`` other than zero;
- ``pkt_type`` other than 0x00 and the link's AxC data type;
- a ``flow_id`` whose RXMAP entry is not valid;
- a kind mismatch, which is an AxC ``pkt_type`` for a control flow, or
  ``pkt_type`` 0x00 for an AxC flow or with a subtype other than that of the
  local flow;
- an AxC payload (frame less header, FCS and pad) other than
  ``ceil(N_bf·N_c/8)`` bytes of its container, N_bf and N_c being those of
  the bank given by the bank rule for the length check in the interface
  chapter, or a pad field larger than the frame holds;
- a VSD or Ctrl_AxC payload other than the length of the demapper rules of
  the interface chapter, from the flow's K_hf, V and SEG and the segment
  index, in the bank of the same rule.

Slow C&M segments of a wrong length are not bad headers. They reach
reassembly, which does not store them, and their frame counts as HDO_REASM
when it is dropped at the head.

Link and port events can all occur in every cycle and are counted in
registers. Per-flow events come from nine sources (the packetizers and
playout buffers of the four links, and the parser) with valid and ready. Each
source feeds a two-entry queue, and its ready is high whenever that queue has
room and the core is out of reset, whatever the other sources do. One queued
event is taken per cycle in round-robin order and counted in a RAM by a
read-modify-write pipeline that forwards results between back-to-back events
on the same counter. A read of a per-flow counter takes the place of one
event in that pipeline. A playout buffer merges its LOST events per flow, so
LOST can rise by up to 255 at a time and reaches the RAM up to about
1,000 cycles after the miss (playout chapter, flow events).

A counter read and an increment in the same cycle: the read returns the value
before that increment, and the increment is counted for the next read. No
event is lost to a read.

Resets
------

While the core is in reset or clearing its counters (interface chapter,
Clocks and resets), every APB access completes with ``PSLVERR`` and zero
read data, in its first access cycle once the reset has reached the APB side
(below). An access that was waiting for the core when the core reset
asserted completes the same way, unless the core had already answered it, in
which case it may also complete with its own answer. The exception is the
hold after an APB reset, in which an access waits for the core instead
(interface chapter).

The core reset reaches the APB side as the core's ready (``eng_open``)
falling at the input of the two-flop synchronizer ``u_core_sync`` on
``pclk``. An access whose SETUP
phase falls on one of the first two ``pclk`` edges after that point (three,
if a synchronizer flop resolves late) still waits, and completes with
``PSLVERR`` and zero read data after at most three wait states, in its
fourth access cycle at the latest. An access that was already waiting
completes on the fourth ``pclk`` edge after that point at the latest (the
fifth, if a flop resolves late). Ready falls there a short time after the
``rst_n`` pin asserts, behind the core reset synchronizer, the buffered core
reset net and ``eng_open``. In a laid-out block this delay is a small part of
a ``pclk`` period (implementation notes, Untimed reset paths), and in RTL
simulation it is zero.

Ready rises again two ``clk`` cycles after the counter clear has ended, or
later if the APB side still holds the request of an access that the reset
cut. An access whose SETUP phase falls on one of the first two ``pclk``
edges after ready rises (three, if a synchronizer flop resolves late) is
still refused, and a later one runs.

The APB reset ``presetn`` leaves the core running, as given in the interface
chapter. An access that the core has taken runs to its end there and its
answer is discarded, so a COMMIT write that ``presetn`` cuts may or may not
have run, and a commit that it started goes on. A repeated COMMIT is not
harmless, because after a completed commit it makes the other bank active
again, with the tables of the configuration before. Before it writes COMMIT
again, software therefore reads STATUS of that link. The first access after
an APB reset is held until the core has finished any access that the reset
cut, so the read shows the outcome of the cut COMMIT:

.. list-table::
   :header-rows: 1

   * - STATUS
     - Cut COMMIT
     - Software
   * - BUSY set
     - accepted, in progress
     - waits for BUSY to fall and does not repeat it
   * - BUSY clear, ACT_BANK not the bank active before the COMMIT
     - completed
     - does not repeat it
   * - BUSY clear, ACT_BANK unchanged
     - refused or never run
     - repeats it

The bridge between the two clocks is described in the implementation notes.
