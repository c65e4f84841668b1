Implementation
==============

The switch is built for IHP SG13G2 at 96 MHz with one clock. Synthesis maps the RTL onto the
SG13G2 standard cells at the slow corner (1.08 V, 125 C), with the slow Liberty and LEF of the
SRAM macros in the same run. The whole switch holds about 1.4 million cells, far above the
40,000 at which we lay out unit by unit, so every unit and both cell buffers are laid out
alone with the budgets that their ports have inside the switch, and the whole switch is
synthesized and timed (``make synth``). The switch has no layout of its own. Layout runs the stock OpenROAD-flow-scripts and times
every block at the slow corner and at the fast one (1.32 V, -40 C for the cells and -55 C for
the macros). The tools that run each step, and their versions, are listed under ``tools/``.

Constraints
-----------

The switch top has ``syn/pc_switch.sdc``. Every unit has ``syn/pc_unit.sdc``, which gives a
unit alone the budget that each of its ports has inside the switch, by the classes of the
specification (Timing at unit boundaries). Both files take the same clock, uncertainty, port
drive and load.

=========================================  ==================================================
Item                                       Value
=========================================  ==================================================
Clock ``clk``                              10.417 ns (96 MHz)
Clock uncertainty                          0.25 ns
Registered input of a unit                 max 3.13 ns (30% of the period)
Registered output of a unit                max 7.29 ns (70%)
Top-level port, at the switch or a unit    max 3.44 ns (33%), in and out
Same-cycle port with share s               max (100 - s)% of the period
``obs`` ports of the queue units           max 0 ns
``rst_n``, at the switch and every unit    max 3.44 ns (33%), at ``pc_cbuf`` 3.13 ns (30%)
Every port                                 min 0.2 ns
Input drive                                ``sg13g2_buf_4``
Output load                                0.02 pF
=========================================  ==================================================

There are no timing exceptions. ``rst_n`` is a top-level port like the others, because every
unit registers it before any logic and drives its own reset tree from that flop. The cell
buffers take the registered reset of their queue unit, so their ``rst_n`` is a registered
input. The ``obs`` ports of ``pc_inq`` and ``pc_outq`` feed only the monitors of
the testbenches and are left unconnected in the switch, so a unit may use the whole period to
reach them.

Synthesis flattens an interface port of a unit into one port per member of its modport,
named ``port.member`` (``room.grant_valid``), and an array of interface ports into
``port[i].member`` (``req[3].head_len``). The patterns of the same-cycle list put ``*`` in
place of the index.

Same-cycle ports
~~~~~~~~~~~~~~~~

A few signals are decided and used in one cycle. ``syn/same_cycle.tcl`` lists them by unit
and port pattern with the share of the period that each side may use, and the two shares of
a signal add up to 100. A pattern that matches no port of its unit stops synthesis and
layout, so a renamed port cannot fall back to the default budget unnoticed. The cell buffer
has no row, because its read outputs come from the head of its output FIFO.

=============================================  ======================  ======================
Signals                                        Sender                  Receiver
=============================================  ======================  ======================
``room.grant_*``                               ``pc_alloc`` 25%        ``pc_outq`` 75%
``req.head_*``                                 ``pc_inq`` 35%          ``pc_alloc`` 65%
``req.head_busy``, ``req.grant_*``             ``pc_alloc`` 25%        ``pc_inq`` 75%
``pkt.valid``, ``pkt.sop``, ``pkt.cells``      ``pc_outq`` 30%         ``pc_ltx`` 70%
``pkt.ready``                                  ``pc_ltx`` 30%          ``pc_outq`` 70%
``bufstat.avail_cells``                        ``pc_inq`` 25%          ``pc_fc`` 75%
``bufstat.promised_cells``                     ``pc_fc`` 30%           ``pc_inq`` 70%
=============================================  ======================  ======================

We took the shares from the unit netlists of ``make synth-units NPROC=2`` on ``a5ca8dc``,
timed with ideal clocks before repair. The sender's figure is the time from the clock edge to
the port and the receiver's the time from the port to the setup of a register. The receiver
gets the larger share wherever the sender drives from registers.

Corners and hold
~~~~~~~~~~~~~~~~

Setup and hold are checked at both corners from the parasitics extracted after routing. Hold
is repaired to 0.2 ns above zero, so that the routed parasitics do not turn it negative, and
must end at zero or more. Setup is repaired to zero unless a block setting below says
otherwise.

Memories
~~~~~~~~

Every array above 4,096 bits is placed in a two-port SRAM macro of the PDK
(``RM_IHPSG13_2P_*``) behind the RAM wrapper ``pc_ram_2p``. Smaller arrays are flops. Each cell
buffer has 13 macros and each transmitter 3, so the switch holds 232.

- The data rows, the packet headers and the trailers (two 256 x 32 macros) of both cell
  buffers are macros.
- The cell links, the packet links and the free list each fill one 256 x 16 macro (13 of 16
  bits at the input, 12 at the output). With these on flops (``LINK_MACRO=0``) the output
  buffer took 37,168 cells and 1.473 mm2 against 15,736 cells and 1.275 mm2 on macros
  (``make synth-pc_cbuf_out`` on ``117666b``), so both buffers use macros.
- The chain tags stay in flops with SECDED of their own (256 x 13 at the input, 128 x 12 at
  the output). Their read address comes from the link decoder on the latest path of the
  buffer, and a macro in their place was not tried.
- The replay buffer of each transmitter is a macro.

``syn/pdn.tcl`` gives the macros a power grid of their own. Metal5 stripes cross their Metal4
supply pins and join the TopMetal1 straps of the core grid, and both ``VDD!`` and
``VDDARRAY!`` go to ``VDD``.

Layout settings
~~~~~~~~~~~~~~~

Every block is laid out from one ``syn/config.mk``. A block gets a setting of its own only
where the shared one failed, and each is there for this reason:

.. list-table::
   :header-rows: 1
   :widths: 14 34 52

   * - Block
     - Setting
     - Reason
   * - every block
     - core utilization 40%, placement density 0.60, macro halo 20 um
     - Defaults of the flow for these blocks.
   * - every block
     - pins at least one track apart
     - The allocator and the crossbar have thousands of ports, so pins may take every track.
   * - every block
     - hold margin 0.2 ns, setup margin 0, repair of every failing endpoint
     - Routed parasitics must not turn the hold slack negative.
   * - every block
     - fill cells ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only
     - The decap cells break rule M1.b of the PDK's DRC deck.
   * - ``pc_xbar``
     - core utilization 30%, pins two tracks apart
     - With its 3,278 port bits on neighbouring tracks of a core sized for 40%, every net was
       routed but 2,235 router violations were left, every one within 20 um of the die edge,
       where the vias of two neighbouring pins collide. Repair and the clock tree raise the
       utilization to 41%.
   * - ``pc_alloc``
     - core utilization 32%, pins two tracks apart
     - With its 5,614 port bits on neighbouring tracks, the layout of ``7963542`` left 1,826
       router violations at the die edge, as the crossbar did. Two tracks apart the pins need
       a die perimeter of 5,390 um, which a core at 40% does not give.
   * - ``pc_inq``
     - setup margin 0.2 ns
     - Repair to zero left the path from the cell-link macro through the link decoder into
       the chain check's tag read register 0.036 ns short at the slow corner after routing
       (``2200b7d``), and repair to 0.1 ns left it 0.012 ns short (``77fec0e``).
   * - ``pc_outq``
     - setup margin 0.2 ns
     - Repair to zero left the path from the input ``beat.eop`` into the flag rows of the cell
       buffer 0.060 ns short at the slow corner after routing (``e426cd2``).
   * - ``pc_cbuf_in``
     - core utilization 55%, clock sink clusters of up to 30 registers within 150 um, setup
       margin 0.4 ns
     - At 40% the core was 2.2 mm wide and the clock tree 14 levels deep, reaching the
       registers up to 2.4 ns after the clock port while the macros got it after about
       0.9 ns. Every input that reaches a register directly then needed about 2 ns of hold
       delay (13,269 hold cells), which pushed the enqueue paths past the clock (-0.411 ns on
       ``b7e89b7``). With a setup margin of 0.2 ns the hold delay put on the write row's path
       through the SECDED encoder into a data macro left it 0.315 ns short at the slow corner
       (``b27105c``). Margins of 0.4 ns for setup and of 0.1 ns for hold both met (0.248 and
       0.146 ns), and we kept the first.
   * - ``pc_cbuf_out``
     - core utilization 55%, setup margin 0.4 ns
     - The buffer met the clock after global routing (+0.08 ns) and lost it in detailed
       routing (-0.397 ns on ``b7e89b7``), on the read of the cell-link macro into the tag
       read register, where three small cells drive long wires round the macros.
   * - ``pc_switch``
     - placer timing and routability passes off, no repair after global routing, no
       optimization pass after legalization
     - Kept from the one flat layout of the whole switch (Whole switch below). The placer's
       passes time and route the whole netlist at every step, and without them placement
       stays within the memory of a shared machine.

Flow
----

- ``make elab`` reads the whole design and refuses latches, combinational loops and undriven
  or multiply driven nets. The SRAM simulation models are trusted files and the macros stay
  black boxes.
- ``make synth`` synthesizes ``pc_switch`` whole and reports its area, cells and worst paths.
  ``make synth-BLOCK`` does the same for one unit and ``make synth-units`` for every unit.
  ``pc_cbuf`` is built twice, as ``pc_cbuf_in`` (256 cells, 12 queues) and ``pc_cbuf_out``
  (128 cells, 5 queues).
- ``make pnr`` takes each block of ``PNR_BLOCKS`` (every unit and both cell buffers) through
  synthesis, placement and routing. It then proves the synthesized netlist
  equal to the RTL for every run that starts with a reset, and the routed netlist equal to the
  synthesized one register by register. It fails on a synthesis estimate that misses the
  clock, a router DRC violation, an unrouted net, a negative setup or hold slack at either
  corner, or a failed proof. ``make pnr-BLOCK`` runs one block.
- ``make layout-BLOCK`` lays out the netlist of the last synthesis as it stands and checks it
  the same way, also where synthesis missed the clock. ``make equiv-BLOCK`` runs both proofs
  on the last layout of a block, which the other two targets skip when the layout misses the
  clock.
- ``make layout-table`` writes the first table of Layout results from the reports of the
  blocks in ``PNR_BLOCKS`` (or ``LAYOUT_BLOCKS``), and fails on a missing report, a line it
  cannot read, or a proof older than its layout. It writes only the blocks it is given.
- ``make drc-BLOCK`` runs the PDK's own DRC deck on the GDS of a layout, in ``NPROC`` parts at
  once. ``DRC_ARGS`` passes options of the deck, such as ``--table=metal1`` to run one rule
  table alone.
- ``make gls-UNIT`` simulates the synthesized netlist of a unit under the unit's own
  testbench, and ``make gls`` every unit that has one. ``make gls-switch`` does the same for
  the whole switch, under a testbench that ``make sim4-switch`` runs on the RTL.

Synthesis results
-----------------

Slack is the synthesis estimate of the layout at the slow corner, in ns, and a negative figure
is a miss. Area holds the macros.

Units
~~~~~

Every row is the synthesis step of ``make pnr-BLOCK NPROC=2``, the command of ``make
synth-BLOCK``, run on the commit of the block's layout (Layout results). The RTL of every
block is that of this tree. The RAS block is synthesized with the 58 event inputs that the
switch gives it.

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 9 59

   * - Block
     - Cells
     - Registers
     - Slack
     - Latest path
   * - ``pc_lrx``
     - 2,110
     - 401
     - +1.89
     - ``expected_seq[5]`` to ``ctl.ack_seq[5]``
   * - ``pc_ltx``
     - 18,337
     - 3,779
     - +0.11
     - ``link.tx_room[1]`` to ``u_out.tx_data_o[3]``
   * - ``pc_fc``
     - 2,826
     - 516
     - +0.05
     - ``cfg.credit_window[1]`` to ``adv_limit[15]``
   * - ``pc_inq``
     - 77,956
     - 12,073
     - +0.03
     - data macro of the cell buffer to ``u_cbuf.u_read.slot[500]``
   * - ``pc_outq``
     - 86,213
     - 13,130
     - +0.04
     - cell-link macro of the cell buffer to ``u_store.u_cbuf.u_tag.rd_data[5]``
   * - ``pc_cbuf_in``
     - 54,701
     - 9,199
     - +0.06
     - cell-link macro to ``u_tag.rd_data[1]``
   * - ``pc_cbuf_out``
     - 29,165
     - 4,775
     - +0.04
     - trailer macro to ``u_read.slot[284]``
   * - ``pc_alloc``
     - 44,912
     - 3,209
     - +0.006
     - ``g_output[7].u_output.stale`` to ``req[5].grant_discard``
   * - ``pc_xbar``
     - 16,487
     - 1,897
     - +0.06
     - ``order_read[2]`` to ``beat_in[1].ready``
   * - ``pc_notify``
     - 1,772
     - 368
     - +0.28
     - ``req[0].valid`` to ``bcast_prefix[31]``
   * - ``pc_ras``
     - 12,585
     - 2,845
     - +0.01
     - ``event_q[174]`` to ``ras.err_pulse``
   * - ``pc_csr``
     - 19,610
     - 3,402
     - +0.009
     - ``write_addr_q[10]`` to ``cfg.port_rst_next[4]``

Every unit meets 96 MHz alone with the budgets it has in the switch. Synthesis trades area for
slack until a unit just meets the clock, so the slack of a unit that meets says little beyond
that, and it moves by about 0.1 ns from run to run on paths that no change touched.

Whole switch
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 10 8 10 10 24

   * - Make target
     - Cells
     - Registers
     - Area mm2
     - Macros
     - Slack
     - Commit
     - Run
   * - ``make synth NPROC=2``
     - 1,373,429
     - 201,645
     - 41.37
     - 232
     - -0.21
     - ``01ece46``
     - 5.8 minutes, beside the test list and a CI run
   * - ``make synth NPROC=2``
     - 1,378,039
     - 201,197
     - 41.38
     - 232
     - -0.26
     - ``01a3754``
     - 2.8 minutes, beside unit layouts
   * - ``make synth NPROC=3``
     - 1,376,399
     - 200,668
     - 41.34
     - 232
     - -0.25
     - ``e426cd2``
     - 3.3 minutes, 4.3 GB at most

The first row is the best estimate of the whole switch so far. The paths that hold the switch
are in Timing closure.

Layout results
--------------

============  ========  ======  ========  ======  ==========  =========  ==========  =========  =====  =====
Block            Cells  Macros   Die mm2  Util %  Setup slow  Hold slow  Setup fast  Hold fast    DRC  Equal
============  ========  ======  ========  ======  ==========  =========  ==========  =========  =====  =====
pc_lrx           3,034       0     0.121      51       1.999      0.615       2.505      0.189      0    yes
pc_ltx          25,713       3     1.460      47       1.523      0.632       2.279      0.152      0    yes
pc_fc            3,930       0     0.140      52       0.945      0.622       2.099      0.190      0    yes
pc_inq         104,460      13     6.401      45       0.283      0.389       1.505      0.062      0    yes
pc_outq        116,700      13     6.088      46       0.058      0.567       1.719      0.118      0    yes
pc_cbuf_in      80,832      13     4.060      63       0.248      0.624       1.781      0.163      0    yes
pc_cbuf_out     44,802      13     2.850      62       0.418      0.506       1.853      0.124      0    yes
pc_alloc        61,335       0     1.895      41       0.109      0.616       1.378      0.122      0    yes
pc_xbar         25,255       0     0.842      40       0.456      0.739       1.833      0.202      0    yes
pc_notify        2,909       0     0.097      56       2.035      0.583       2.521      0.190      0    yes
pc_ras          21,770       0     0.629      60       0.500      0.614       1.870      0.197      0    yes
pc_csr          25,980       0     0.853      50       0.786      0.635       1.987      0.179      0    yes
============  ========  ======  ========  ======  ==========  =========  ==========  =========  =====  =====

Each row is the last layout of its block, written by ``make layout-table`` from its own run.
Cells count standard cells after repair and clock tree synthesis, without fill, tap and end
cells. Utilization is that of the core, macros included. Slacks are in ns at the slow corner
(1.08 V, 125 C) and the fast one. DRC counts the router's violations. Equal says that the
routed netlist was proved equal to the synthesized one and that to the RTL.

Every block meets the clock at both corners, with every net routed and no router violation.
The table below gives the make target and commit of each row. No commit after a block's own
changes the RTL of that block, so every layout is of the RTL of this tree. Wall time is that
of the whole make call and memory that of the largest single process, on a machine shared at
a load of 4 to 7 with other layouts and test runs. For the six rows of commits f1ebd91 to
8bff2c1, wall time runs from the first file of the synthesis to the proof, and memory is that
of the largest layout step.

===========  ================================  =======  =========  =========
Block        Make target                       Commit    Wall min  Memory GB
===========  ================================  =======  =========  =========
pc_lrx       ``make pnr-pc_lrx NPROC=2``       f1ebd91        1.2       0.41
pc_ltx       ``make pnr-pc_ltx NPROC=2``       f1ebd91        1.6       0.62
pc_fc        ``make pnr-pc_fc NPROC=2``        7963542        0.8       0.39
pc_inq       ``make pnr-pc_inq NPROC=2``       3c97dbf       11.4       1.42
pc_outq      ``make pnr-pc_outq NPROC=2``      8bff2c1        7.1       1.41
pc_cbuf_in   ``make pnr-pc_cbuf_in NPROC=2``   08a9847        6.8       0.95
pc_cbuf_out  ``make pnr-pc_cbuf_out NPROC=2``  b27105c        6.8       0.74
pc_alloc     ``make pnr-pc_alloc NPROC=2``     2c4969c        3.5       0.79
pc_xbar      ``make pnr-pc_xbar NPROC=2``      7963542        1.9       0.55
pc_notify    ``make pnr-pc_notify NPROC=2``    7963542        0.8       0.39
pc_ras       ``make pnr-pc_ras NPROC=2``       2c4969c        0.9       0.48
pc_csr       ``make pnr-pc_csr NPROC=2``       2c4969c        1.1       0.53
===========  ================================  =======  =========  =========

A unit laid out alone reaches its flops through a clock tree of 1.5 to 2.4 ns at the slow
corner, while its registered outputs are timed from an ideal edge. A registered output must
therefore come from a flop with little logic behind it. Five layouts failed on this alone
and were fixed in the RTL:

- ``pc_outq`` missed by 0.068 ns on ``room.ready`` (``d05db9f``), which three gates formed from
  six flops behind a 2.00 ns clock tree. The ready is now one flop and the buffer fault through
  one gate, and the checker compares it with its terms in every cycle (``a_ready_terms``).
- ``pc_outq`` missed by 0.051 ns on ``drop_err.ev``, whose valid compared the drop report
  queue's count with zero behind a clock tree 1.96 ns late. The report flag is now a flop of
  its own, and the checker compares it with the count (``a_reporting_flag``).
- ``pc_inq`` missed by 0.456 ns (``1513b72``) on ``bufstat.xoff_prefix``,
  ``req.head_eligible``, the beat outputs and ``pkt.hdr_accept``. These now come from flops
  loaded with their next values.
- ``pc_inq`` missed by 0.105 ns (``4358bc9``) on ``beat.data``, whose row, header and zero
  select fanned ``u_xfer.running`` out to every data bit. The beat outputs are now selected by
  registered copies of the header and row selects (``send_header``, ``send_row``), each driving
  about 32 bits and loaded from the same next state as the flops they copy, and the checker
  compares every copy with its original (``a_send_header``, ``a_send_row``).
- ``pc_cbuf_in`` missed by 0.202 ns with its layout settings on ``head_hdr``, ``head_cell``
  and ``head_valid``, which a two-way slot multiplexer drove. The head outputs are now flops
  of their own, loaded with what the head slot will hold after the clock. A first version
  that took the reset into that select missed by 0.179 ns on ``rst_n`` through the hold
  buffers (``92666e4``), so the reset is left out of it and the copies may differ from the
  slot for one cycle after a reset, while ``head_valid`` is low.

Whole switch
~~~~~~~~~~~~

The switch is laid out unit by unit, each unit alone with the budgets of its ports in the
switch, and has no layout of its own. One flat layout of the whole switch on ``b7e89b7`` was
stopped twice in clock tree synthesis when the shared machine ran short of free memory, while
the layout held at most 5.8 GB. After detailed placement its reset tree took 5.9 ns to cross
the die, which leaves the logic behind ``rst_n`` less than a third of the period in a flat
layout.

PDK DRC
~~~~~~~

``make drc-BLOCK`` runs the PDK's own deck on the GDS of a layout. The flow puts no fill shapes
into a block, so the density minimums are left to the chip's fill. Both runs are of the
layouts of ``abf3c6a`` in the table above.

.. list-table::
   :header-rows: 1
   :widths: 14 28 58

   * - Block
     - Make target
     - Result
   * - ``pc_fc``
     - ``make drc-pc_fc NPROC=2``
     - The whole deck in 10.9 minutes. Only the eight global density minimums fail, one each:
       Activ 25.5% of 35% (AFil.g), Metal1 to Metal5 22.9, 6.2, 5.9, 3.5 and 1.8% of 35%
       (M1.j to M5.j), TopMetal1 and TopMetal2 10.4 and 10.5% of 25% (TM1.c, TM2.c). Every
       rule table and the remaining rules are clean.
   * - ``pc_cbuf_out``
     - ``make drc-pc_cbuf_out NPROC=2``, and with ``DRC_ARGS`` set to rule tables
     - All 37 rule tables are clean (82 minutes). The density check gives 72 findings: the
       eight global minimums and the 800 um window coverage of Metal1 to Metal5 (M1Fil.h 1,
       M2Fil.h to M5Fil.h 16, 15, 16 and 16), which the chip's fill covers. The remaining
       rules did not finish in two runs of about an hour each, and write nothing until they
       end.

Equivalence
-----------

``make pnr-BLOCK`` proves the synthesized netlist equal to the RTL, for every run that starts
with a reset, and the routed netlist equal to the synthesized one register by register.
``make equiv-BLOCK`` runs both on the last layout of a block. Each row below is the layout of
the same block in Layout results.

===========  ================================  =======  ==================  =====================
Block        Make target                       Commit   RTL to synthesized  Synthesized to routed
===========  ================================  =======  ==================  =====================
pc_lrx       ``make pnr-pc_lrx NPROC=2``       f1ebd91        1.2       0.41
pc_ltx       ``make pnr-pc_ltx NPROC=2``       f1ebd91        1.6       0.62
pc_fc        ``make pnr-pc_fc NPROC=2``        7963542  equal               equal
pc_inq       ``make pnr-pc_inq NPROC=2``       3c97dbf       11.4       1.42
pc_outq      ``make pnr-pc_outq NPROC=2``      8bff2c1        7.1       1.41
pc_cbuf_in   ``make pnr-pc_cbuf_in NPROC=2``   08a9847        6.8       0.95
pc_cbuf_out  ``make pnr-pc_cbuf_out NPROC=2``  b27105c        6.8       0.74
pc_alloc     ``make pnr-pc_alloc NPROC=2``     2c4969c  equal               equal
pc_xbar      ``make pnr-pc_xbar NPROC=2``      7963542  equal               equal
pc_notify    ``make pnr-pc_notify NPROC=2``    7963542  equal               equal
pc_ras       ``make pnr-pc_ras NPROC=2``       2c4969c  equal               equal
pc_csr       ``make pnr-pc_csr NPROC=2``       2c4969c  equal               equal
===========  ================================  =======  ==================  =====================

The switch has no layout of its own, so it has no proof of a routed netlist.

Gate-level simulation
---------------------

``make gls-UNIT`` synthesizes the unit once for each value of ``PORT`` that its testbench uses,
with ``syn/pc_unit.sdc``, and simulates the netlists in the four-state simulator with the
kit's cell models and no timing. ``dv/gls/wrap.py`` wraps them in a module with the unit's own
name and ports, so the testbench is the one that runs on the RTL. The unit's bound checker is
left out, because it reads internal signals. Where a testbench flips a stored bit through a RAM
wrapper (``pc_ram_flip``), the wrapper module holds a block of the same name and path that
flips the bit in the SRAM model inside the netlist, so these fault cases run on the netlist
too. Every register starts unknown, and the wrapper fails the run when:

- a register that synthesis built with a synchronous set or clear is still unknown in the
  first cycle after ``rst_n`` rises,
- a control output (a valid, ready, request, acknowledge, busy, eligible or change flag, a
  link state, retrain, interrupt or error response) is unknown in any cycle after reset.

A copy of the ``pc_fc`` netlist in which one reset register holds its own value fails both
checks. Data outputs are left to the compares of the testbench, and a compare with ``==`` lets
an unknown value pass.

Units
~~~~~

Every run used seed 1, and the RTL of each unit is that of this tree. Time is that of the whole
make call, syntheses included, on a machine shared with layouts and CI runs.

=========  =========  ====  =======  ===============================================  ======
Unit       Testbench  PORT  Commit   Result                                           Time
=========  =========  ====  =======  ===============================================  ======
pc_fc      fc         0, 1  99209d5  1,927,371 checks passed                          3 s
pc_lrx     link       2, 5  f1ebd91  340,908 checks passed                            7.4 min
pc_ltx     link       2, 5  f1ebd91  340,908 checks passed, with replay-buffer flips  41 min
pc_alloc   alloc            2c4969c  56 tests passed                                  18 s
pc_xbar    xbar             2c4969c  6 tests passed                                   9 s
pc_notify  notify           2c4969c  6 tests passed                                   2 s
pc_ras     csr              2c4969c  153,853 checks passed                            5 s
pc_csr     csr              2c4969c  153,853 checks passed                            10 s
=========  =========  ====  =======  ===============================================  ======

The link testbench has no shorter gate-level mode, so the two transmitter netlists take the
longest.

The unit testbenches of ``pc_cbuf``, ``pc_inq`` and ``pc_outq`` do not run on a netlist,
because they read or force nets inside the unit that a netlist does not keep under their
names. These units run at gate level inside the switch netlist (``make gls-switch`` below).
The counts below were taken on an earlier tree. Since then the cell-buffer testbench also
reads the data scrub's ``accepted``, the queue's ``pkts_above`` and ``pkts_below`` and the
link scrub's state, and the input-queue testbench reads the head and drop count under
``u_dequeue``.

- The cell-buffer testbench reads 18 signals inside the buffer, reads the SRAM model arrays
  under their RTL paths and forces ``free_valid`` and ``free_count``. In the input-size
  netlist (43,105 cells) five of the 18 are flops kept under their names (``u_free.owned``,
  ``u_free.read_pointer``, ``u_data_scrub.state``, ``u_data_scrub.row``,
  ``release_line``). The others, the register ``reserved_cells`` among them, are gone, and
  the SRAM models survive only under escaped instance names.
- The input-queue testbench reads 13 paths into the unit. In the netlist for ``PORT=3``
  (65,341 cells) five are flops that keep their names (``u_head.expired``,
  ``drop_counted``, ``avail_cells``, ``u_cbuf.fault``, ``u_cam.copy_q``). Of the eight
  removed nets, ``droppable`` only feeds a cover count, ``blocked`` can be read from
  ``obs.in_blocked`` and ``parent_idle`` is forced for one fault case, but the testbench model
  predicts the unit from the other five, so they would have to be added to the ``obs`` port.
  That RTL change has not been made. The testbench now also reads the buffer's returns
  (``u_cbuf.release_valid``, ``u_cbuf.release_q``), which we have not looked up in a netlist.
- The output-queue testbench reads and forces 25 paths into the unit.
- The queue testbenches corrupt one copy of a CAM or overflow entry by writing its flops, and
  a flop of the cell library holds its state in a primitive that a testbench cannot write.
  Forcing the D input for one clock edge would be the way in.

Whole switch
~~~~~~~~~~~~

The top-level harness binds its monitor and fault code into the internal interfaces of
``pc_switch``, which a flat netlist does not have. The switch netlist therefore runs under a
testbench of its own, ``dv/gls/switch_tb.sv``, which instantiates ``pc_switch`` alone and drives
each port with an endnode of the harness through a PHY channel of 8 cycles each way. The
endnodes, their link protocol, CRCs and framing are the C++ of ``dv/fabric``, called through a
DPI shim (``dv/gls/switch_partner.cpp``). Nothing in it reads a signal inside the switch, so
the same testbench runs on the RTL (``make sim4-switch``, bound checkers included) and on the
synthesized netlist (``make gls-switch``). Endnode n sits on port n, so the route of a packet
is its destination as one turn. A run has three steps:

- Reset for 16 cycles, after which every link must come up within 4,000 cycles. An APB read
  of ``ID`` whose setup phase is the first cycle out of reset, the second after ``rst_n``
  rises, must return its value.
- Idle latency. One packet for each of the 56 ordered pairs of ports, sent alone with 64 idle
  cycles after its delivery. Every third packet has one payload word, every third 32 and the
  rest a drawn length. The cycle of the header word on ``tx_data_o`` less its cycle on
  ``rx_data_i`` must not exceed 24.
- Uniform traffic. ``SWITCH_PACKETS`` packets (400 unless set) at a load of 0.6 from every
  endnode, each to a drawn other endnode with 1 to 32 words. The run fails if no packet is
  delivered for 20,000 cycles.

Every expected value comes from the endnodes' record of what they sent and from the route
table. These are checked at the ports:

- every packet leaves on the port that the low turn of its route names, with the route shifted
  by one turn, and is delivered exactly once, at that endnode,
- length, flow sequence, payload words and CRC-32 are those sent,
- the packets of one input and output pair arrive in the order they were sent,
- the port monitors of the harness check the bring-up words, the CRC of every control word,
  the credit limits and the ACK and credit spacing, and no credit limit is passed,
- from the first edge with ``rst_n`` high, every word on ``tx_data_o`` and every control
  output (``tx_ctrl_o``, ``phy_retrain_o``, ``pready_o``, ``pslverr_o``, ``irq_o``) is known in
  every cycle, and ``prdata_o`` is known when the APB read completes. On the netlist the
  wrapper's register check applies as well.

Two copies show that an unknown value after reset fails the run. With ``own_resume`` of
``pc_fc`` left out of its reset in a copy of the RTL, ``make sim4-switch`` fails on unknown words
on ``tx_data_o``. With the ``own_resume`` flop of port 0 holding its own value in a copy of the
wrapped netlist, the wrapper reports the register, the testbench the unknown word and the port
monitor an INIT with a bad CRC, and link 0 never comes up.

==============  =======  ====  =======  =======  ============  ===========  =========================
Target          Design   Seed  Commit   Packets  Idle latency  Port checks  Result
==============  =======  ====  =======  =======  ============  ===========  =========================
``gls-switch``  netlist  1     01ece46  456      17            2,736        pass, 26 minutes, loaded
``gls-switch``  netlist  1     01a3754  456      17            2,736        pass, 6.4 minutes
``gls-switch``  netlist  1     2599363  456      17            2,736        pass, 4.2 minutes, 4.2 GB
``gls-switch``  netlist  1     abf3c6a  456      17            2,736        pass, 7.4 minutes
``gls-switch``  netlist  2     abf3c6a  456      16            2,736        pass, 1.7 minutes
``gls-switch``  netlist  3     abf3c6a  456      17            2,736        pass, 1.7 minutes
==============  =======  ====  =======  =======  ============  ===========  =========================

Each run is of the netlist of synthesis on the RTL of its commit, with the switch laid out
unit by unit and no routed netlist of its own. The runs of ``abf3c6a`` after seed 1 reused its
netlist, so their time is the simulation alone. Packets counts the 56 single packets and those
of uniform traffic. Idle latency is the worst of the 56, in cycles. Port checks are six per
packet (output port, route, delivered once, destination, contents and order), and the
testbench adds eight of its own. The harness's idle-latency scenario measures up to the first
payload word, a cycle after the header, and so reports 18 cycles for the same switch. Under
uniform traffic the header latency was 31.1 cycles on average and 123 at worst with seed 1.
In every run no endnode replayed. On ``01a3754`` every unit registers ``rst_n``, so the first
APB read starts a cycle later than on the older commits.

The synthesis of ``make gls-switch`` gives the same cell and register counts as ``make synth``
on the same commit. Once, on an older tree, the simulator stopped after
bring-up and went on in a much slower mode until the machine ran out of memory, while the same
command passed on every other run, so a netlist run should not share the machine with another
large job.

Timing closure
--------------

Every unit meets 96 MHz alone with the budgets it has in the switch, and every unit layout
meets both corners. The whole switch misses in the synthesis estimate, by 0.21 ns on this tree
(``01ece46``), its best figure so far, so ``make synth`` fails. We keep the clock,
add no timing exception and shorten the paths in the RTL.

The switch misses on paths that lie inside units which meet alone, for two reasons:

- Once the clock is out of reach for the whole netlist, synthesis aims at what it can reach
  and stops repairing paths at some distance from the worst, so a path that synthesis closes
  in the unit is left longer in the switch. A wide select that the unit netlist buffers in
  two levels became a chain of six or seven inverters in the switch.
- The timing of the whole netlist has longer wires and less repair than the estimate that
  fails ``make synth``, so its endpoint figures are worse than the estimate.

Two rounds of shorter RTL forms were made on the worst paths, and a third took the output
queue's pair. Each moved the worst endpoints to another unit rather than closing the switch:

===========  ==========================================================  ========  ==============
Commit       Change                                                      Estimate  Worst endpoint
===========  ==========================================================  ========  ==============
``42f470a``  before the rounds                                           -1.00     -2.12
``abf3c6a``  allocation compares registered, CAM repair one-hot, cell    -0.58     -1.68
             buffer scrubs and counts from flops, transmitter held
             counts
``4358bc9``  isolation compares on each CAM copy, the parity picking     -1.22     -2.25
             the one-bit result
``e426cd2``  output stream flags and start-slot sums from flops          -0.25     -1.48
``2599363``  a waiting internal notification dropped when its SAQ no     -0.47     -1.56
             longer owes it
``01a3754``  a register on ``rst_n`` in every unit, the link, queue and   -0.26     -1.66
             RAS mends
``01ece46``  the receiver's NAK request, drop reasons, input room and     -0.21     -1.37
             output allowances taken from the buffer's returns
===========  ==========================================================  ========  ==============

On ``01ece46`` the twenty worst endpoints that ``make synth`` lists are all bits of
``g_port[5].u_inq.u_iso.xoff_prefix``, from ``g_port[5].u_inq.u_lookup.enq_cells`` through the
SAQ reserve check into the allocation, at -1.37 ns at worst. ``pc_inq`` meets alone by
0.03 ns in synthesis and 0.283 ns in layout. The flush counts of the output queues have left
the list, because a discard no longer feeds its length into the flush adders. These were the
ten worst endpoints of the timing of the whole netlist of ``01a3754`` (``make synth NPROC=2``,
1,378,039 cells, 201,197 registers, 41.38 mm2):

==  ======================================================  ====================================================  =====
#   Startpoint                                              Endpoint                                              Slack
==  ======================================================  ====================================================  =====
1   ``g_port[1].u_outq.u_dequeue.u_slots.slot_valid[0]``    ``g_port[1].u_outq.u_free.flush[26]``                 -1.66
2   ``g_port[1].u_outq.u_dequeue.u_slots.slot_valid[0]``    ``g_port[1].u_outq.u_free.flush[25]``                 -1.38
3   ``g_port[1].u_outq.u_dequeue.u_slots.slot_valid[0]``    ``g_port[1].u_outq.u_free.flush[35]``                 -1.24
4   ``g_port[1].u_outq.u_dequeue.u_slots.slot_valid[0]``    ``g_port[1].u_outq.u_free.flush[44]``                 -1.17
5   ``g_port[1].u_outq.u_dequeue.u_slots.slot_valid[0]``    ``g_port[1].u_outq.u_free.flush[8]``                  -1.15
6   cell-link macro of ``g_port[6].u_outq.u_store.u_cbuf``  ``g_port[6].u_outq.u_store.u_cbuf.u_tag.rd_data[4]``  -1.11
7   cell-link macro of ``g_port[6].u_outq.u_store.u_cbuf``  ``g_port[6].u_outq.u_store.u_cbuf.u_tag.rd_data[7]``  -1.05
8   ``u_csr.credit_window[1]``                              ``g_port[5].u_fc.adv_limit[11]``                      -1.03
9   ``g_port[1].u_outq.u_dequeue.u_slots.slot_valid[0]``    ``g_port[1].u_outq.u_free.flush[34]``                 -1.02
10  ``u_csr.credit_window[1]``                              ``g_port[5].u_fc.adv_limit[5]``                       -1.02
==  ======================================================  ====================================================  =====

Each miss of ``01a3754``, with its reason:

- The flush count of an output queue (``u_free.flush``) is formed for every outcome of the
  stream and sink frees and the cancel in one cycle. Its start is the start slots'
  ``slot_valid``, through the discarded packet's length and its cell count into the flush
  adders. ``pc_outq`` meets alone by 0.20 ns.
- The chain tag read of an output cell buffer (``u_tag.rd_data``) is addressed by the link
  decoder behind the cell-link macro, the latest path of ``pc_cbuf_out`` alone (+0.06 ns).
- The advertised limit of flow control (``adv_limit``) adds the credit window from the
  register block, the latest path of ``pc_fc`` alone (+0.05 ns).
- The first would need the count registered a cycle ahead, which moves a cycle at the output
  queue's ports, and the specification's tables would have to change with it. We did not make
  that change. The other two meet alone, and we read them as the spread of synthesis of the
  whole switch.

Several units meet in synthesis by less than the run-to-run spread of about 0.1 ns
(Synthesis results). Their layouts meet. A change to one of these units can tip it over, so
its synthesis and layout must be run again.
