Implementation
==============

The switch is built for IHP SG13G2 at 96 MHz, one clock. Synthesis maps the RTL onto the
SG13G2 standard cells at the slow corner (1.08 V, 125 C). Every array above 4,096 bits sits in
a two-port SRAM macro (``RM_IHPSG13_2P_*``), whose slow Liberty and LEF go into the same run.
Smaller arrays are flops. The free lists and the cell and packet links of both cell buffers
sit on 256x16 macros (see Cell buffer below). The layout runs the stock
OpenROAD-flow-scripts on one block at a time, timed at the slow and the fast corner
(1.32 V, -40 C for the cells and -55 C for the macros). The tools and their versions are
listed in ``tools/README.rst``.

Constraints
-----------

The switch top has ``syn/pc_switch.sdc``. Every unit has ``syn/pc_unit.sdc``, which gives a
unit alone the budget that each of its ports has inside the switch, by the classes of the
specification (Timing at unit boundaries). The same-cycle ports and their shares are listed
by unit and port pattern in ``syn/same_cycle.tcl``. A pattern that matches no port of its
unit stops synthesis and layout, so a renamed port cannot fall back to the default budget
unnoticed.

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
``rst_n``                                  max 1.04 ns
Every port                                 min 0.2 ns
Input drive                                ``sg13g2_buf_4``
Output load                                0.02 pF
=========================================  ==================================================

There are no timing exceptions. ``rst_n`` comes from the chip's reset synchronizer beside the
switch and must then reach every control flop through its buffer tree, so it gets a tenth of
the period. The ``obs`` ports of ``pc_inq`` and ``pc_outq`` only feed the monitors of the
testbenches and are left unconnected in the switch, so a unit may use the whole period to
reach them.

Synthesis flattens an interface port of a unit into one port per member of its modport,
named ``port.member`` (``room.grant_valid``), and an array of interface ports into
``port[i].member`` (``req[3].head_len``). The patterns put ``*`` in place of the index.

Flow
----

- ``make elab`` reads the whole design and refuses latches, combinational loops, and
  undriven or multiply driven nets. The SRAM simulation models are trusted files and the
  macros stay black boxes.
- ``make synth`` synthesizes ``pc_switch`` whole and reports its area, cells and worst
  paths. ``make synth-BLOCK`` does the same for one unit, and ``make synth-units`` for all.
  ``pc_cbuf`` is built twice, as ``pc_cbuf_in`` (256 cells, 12 queues) and
  ``pc_cbuf_out`` (128 cells, 5 queues).
- ``make pnr`` takes each block of ``PNR_BLOCKS`` (every unit, both cell buffers and the
  whole switch) through synthesis, placement and routing with ``syn/config.mk``. It then
  proves the synthesized netlist equal to the RTL for every run that starts with a reset,
  and the routed netlist equal to the synthesized one register by register. It fails on a
  synthesis estimate that misses the clock, a router DRC violation, an unrouted net, a
  negative setup or hold slack at either corner, or a failed equivalence check.
  ``make pnr-BLOCK`` runs one block. ``make layout-BLOCK`` lays out the netlist of the last
  synthesis as it stands and checks it the same way, also where synthesis missed the clock.
  ``make equiv-BLOCK`` runs both proofs on the last layout of a block, which the other two
  targets skip when the layout misses the clock.
- ``make layout-table`` writes the table of layout results below from the reports of the
  blocks in ``PNR_BLOCKS`` (or ``LAYOUT_BLOCKS``), and fails on a missing report or a line
  it cannot read.
- ``make drc-BLOCK`` runs the PDK's own DRC deck on the GDS of a layout, in ``NPROC`` parts
  at once. ``DRC_ARGS`` adds options of the deck, such as ``--table=metal1`` to run one rule
  table alone.
- ``make gls-UNIT`` simulates the synthesized netlist of a unit under the unit's own
  testbench (see Gate-level simulation). ``make gls`` runs every unit that has one.
  ``make gls-switch`` does the same for the whole switch under ``dv/gls/switch_tb.sv``,
  which ``make sim4-switch`` runs on the RTL.

Every unit uses ``syn/pc_unit.sdc`` and the switch ``syn/pc_switch.sdc``, with the same config.
The whole switch holds about a million cells, far above the 40,000 at which we lay out unit
by unit. The SRAM macros get a power grid of their own in ``syn/pdn.tcl``, where Metal5
stripes cross their Metal4 supply pins and join the TopMetal1 straps of the core grid. Both
``VDD!`` and ``VDDARRAY!`` go to ``VDD``.

Synthesis results
-----------------

Slack is the synthesis estimate of the layout at the slow corner, in ns, and a negative
figure is a miss. Area holds the macros. The latest figure of every unit and of the whole
switch is in Timing closure (Every unit after the second round). The table below is the
first run with the unit budgets of ``syn/pc_unit.sdc``, ``make synth-units NPROC=2`` on
commit ``a5ca8dc``, with the switch row from ``make synth NPROC=3`` on the same commit.

==================  ==========  =========  ==========  ======  =======
Block               Cells       Flops      Area mm2    Macros  Slack
==================  ==========  =========  ==========  ======  =======
pc_lrx                   1,866        366       0.035       0   +0.007
pc_ltx                  15,552      3,300       0.506       3    -1.16
pc_fc                    2,646        458       0.042       0    -0.20
pc_inq                  52,051      6,803       2.049      13    -6.75
pc_outq                 71,213     10,334       2.130      13    -0.39
pc_cbuf_in              33,178      4,421       1.778      13    -2.33
pc_cbuf_out             20,596      2,561       1.341      13    -2.14
pc_alloc                56,062      2,960       0.666       0    -1.26
pc_xbar                 15,226      1,728       0.217       0    -0.81
pc_notify                  427         47       0.006       0    -0.69
pc_ras                  10,033      2,241       0.182       0    +0.02
pc_csr                  19,433      3,335       0.311       0    +0.03
pc_switch            1,055,272    134,058      35.816     232    -1.12
==================  ==========  =========  ==========  ======  =======

Layout results
--------------

Each row is the last layout of its block with the unit budgets. Each run wrote its own
rows with ``make layout-table LAYOUT_BLOCKS=...``, and the rows of the other blocks were kept
from their own runs, whose reports this tree does not hold. The second table gives the make
target and commit of every row. Cells count standard cells after repair and clock tree
synthesis, without fill, tap and end cells. Utilization is that of the core, macros included.
DRC counts the router's violations, and the last column says whether the routed netlist was
proved equal to the synthesized one and that to the RTL. Slacks are in ns, from the
parasitics extracted after routing, at the slow corner (1.08 V, 125 C) and the fast one. Hold
is repaired to 0.2 ns above zero and must end at zero or more.

============  ========  ======  ========  ======  ==========  =========  ==========  =========  =====  =====
Block            Cells  Macros   Die mm2  Util %  Setup slow  Hold slow  Setup fast  Hold fast    DRC  Equal
============  ========  ======  ========  ======  ==========  =========  ==========  =========  =====  =====
pc_lrx           3,042       0     0.120      51       1.909      0.594       2.469      0.187      0    yes
pc_ltx          24,759       3     1.425      47       1.360      0.638       2.229      0.117      0    yes
pc_fc            3,918       0     0.139      52       0.897      0.618       2.031      0.184      0    yes
pc_inq          89,319      13     5.887      45       0.032      0.615       1.473      0.128      0    yes
pc_outq        103,445      13     5.748      46       0.386      0.569       1.823      0.136      0    yes
pc_cbuf_in      80,003      13     4.018      64       0.102      0.496       1.209      0.162      0    yes
pc_cbuf_out     37,290      13     2.676      61       0.533      0.508       1.551      0.164      0    yes
pc_alloc        60,863       0     1.526      51       0.085      0.698       1.366      0.160      0    yes
pc_xbar         25,823       0     0.845      41       0.434      0.663       1.824      0.171      0    yes
pc_notify        2,881       0     0.098      55       2.045      0.583       2.522      0.189      0    yes
pc_ras          17,398       0     0.515      59       0.621      0.620       1.913      0.181      0    yes
pc_csr          26,061       0     0.853      50       0.994      0.707       2.053      0.172      0    yes
============  ========  ======  ========  ======  ==========  =========  ==========  =========  =====  =====

Wall time is that of the whole make call, as far as it went, and memory is that of the
largest single process. The machine was shared, with a load of 20 to 30 on its eight
cores. A row marked as older has RTL that has changed since its run.

==============  ===================================  ==========  =========  ===========  =========================
Block           Make target                          Commit      Wall min   Memory GB    RTL of this tree
==============  ===================================  ==========  =========  ===========  =========================
pc_lrx          ``make pnr-pc_lrx NPROC=2``          b7e89b7          3.2         0.41   same
pc_ltx          ``make pnr-pc_ltx NPROC=2``          437d9bf       about 8                same
pc_fc           ``make pnr-pc_fc NPROC=2``           b7e89b7          2.9         0.41   same
pc_inq          ``make pnr-pc_inq NPROC=2``          8734f9e           22          1.3   same
pc_outq         ``make pnr-pc_outq NPROC=2``         437d9bf      about 25                older (CAM repair)
pc_cbuf_in      ``make pnr-pc_cbuf_in NPROC=2``      15d4570         28.3                same
pc_cbuf_out     ``make pnr-pc_cbuf_out NPROC=2``     b7e89b7         14.7         0.90   older (tag SECDED, head flops)
pc_cbuf_out     ``make layout-pc_cbuf_out NPROC=2``  7f25cbe         14.7         0.71   older (tag SECDED, head flops)
pc_alloc        ``make pnr-pc_alloc NPROC=2``        b7e89b7         13.6         0.76   same
pc_xbar         ``make pnr-pc_xbar NPROC=2``         c2a2169                             older (reset drop)
pc_notify       ``make pnr-pc_notify NPROC=2``       b7e89b7          3.3         0.41   same
pc_ras          ``make pnr-pc_ras NPROC=2``          b6cfd88                             same
pc_csr          ``make pnr-pc_csr NPROC=2``          b6cfd88                             older (next port reset)
==============  ===================================  ==========  =========  ===========  =========================

The layout of ``pc_cbuf_out`` predates the chain tag SECDED and the head flops (Cell
buffer, Tag SECDED and registered head outputs). The layout of ``pc_outq`` predates
the CAM change that writes a copy repair a cycle after its check (Input queues at 96 MHz),
the crossbar's predates the drop of a grant whose input was in reset in the cycle before,
and the register block's predates the port reset of the next cycle.

``pc_fc`` missed before by 0.594 ns on the path from ``bufstat.xoff_req`` to
``bufstat.xoff_ack``, which now starts at a flop, and meets with 0.897 ns to spare.
``pc_alloc`` meets with 0.085 ns at the slow corner.

The first layout of ``pc_xbar``, with its 3,278 port bits on neighbouring tracks of a
0.58 mm\ :sup:`2` core sized for 40% utilization, routed every net but ended with 2,235 router
violations: 1,399 metal spacing, 772 shorts, 62 cut spacing and 2 others, every one within
20 um of the die edge, where the vias of two neighbouring pins collide. Extraction then
refused the layout. The crossbar's pins now sit two tracks apart on a core sized for 30%
utilization (``syn/config.mk``), which repair and the clock tree raise to 41%, and its row
in the table is that layout.

``pc_outq`` is the first block laid out with its cell buffer and its 13 SRAM macros. The
run took about 25 minutes of wall time, synthesis and both proofs included. Its first run,
on commit ``d05db9f``, routed every net with no router violation and met hold at both corners
and setup at the fast one, but missed setup at the slow corner by 0.068 ns on one endpoint,
the output port ``room.ready``. That port has the registered budget, so it must be driven
within 30% of the period (2.88 ns after the edge), and the clock tree of the 2.4 mm die
reached the launching flop (``u_purge.purging``) only after 2.00 ns. Three gates then
combined six flops into the port. The run stopped at the timing check, so that layout was
not proved equal. Since commit ``437d9bf`` every term of the ready but the buffer fault is
registered in one flop from its next value, and the port is that flop and the fault through
one gate. The checker compares it with the terms in every cycle. Its row in the table is the
layout of that commit, with 0.386 ns of setup slack at the slow corner.

``pc_ltx`` was laid out again on the same commit, with the START and CHARGE words formed
beside the others (Timing closure, Output marks and transmitter check field). Its setup
slack at the slow corner rose from 0.674 ns on ``db3cd4d`` to 1.360 ns, and the run took
about 8 minutes.

Cell buffers
~~~~~~~~~~~~

Both buffers meet the clock in synthesis (+0.10 ns and +0.01 ns). Their first layouts, on
``b7e89b7`` with the settings that every unit shares, missed it (slack in ns, TNS is the
total negative setup slack at the slow corner).

===========  ========  ========  ======  ==========  =========  =========  ==========  =========
Block           Cells   Die mm2  Util %  Setup slow  TNS slow   Hold slow  Setup fast  Hold fast
===========  ========  ========  ======  ==========  =========  =========  ==========  =========
pc_cbuf_in     67,046     5.049      46      -0.411   -170.085      0.735       1.267      0.172
pc_cbuf_out    37,253     3.657      44      -0.397     -2.277      0.684       1.410      0.166
===========  ========  ========  ======  ==========  =========  =========  ==========  =========

Every net was routed with no router violation in both.

- ``pc_cbuf_in`` missed on the enqueue, from ``enq_q[2]`` into the header slot
  ``u_queue.slot_hdr[1021]``. On a 2.2 mm core the clock tree was 14 levels deep and reached
  the registers up to 2.4 ns after the clock port, while the macros got it after about
  0.9 ns. An input reaches its first register with only 0.2 ns of minimum input delay, so
  hold repair put 13,269 hold cells into the block, about 2 ns on each such path, and
  stopped at its buffer limit. The failing path carried ten of them, 5.4 ns in all.
- ``pc_cbuf_out`` met the clock after global routing (+0.08 ns) and lost it in detailed
  routing, on the read of the cell-link macro through the link decoder into the chain
  check's tag register (``u_link`` to ``u_tag.rd_data[0]``). Three small cells on that path
  drive long wires round the macros, with slews of 0.6 to 1.1 ns.

We laid both out once more with the settings of ``syn/config.mk`` for the cell buffers:

- ``pc_cbuf_in``: core utilization 55% instead of 40%, clock sink clusters of up to 30
  registers within 150 um, and setup repair aiming at 0.2 ns instead of zero.
- ``pc_cbuf_out``: core utilization 55%, and setup repair aiming at 0.4 ns, to leave room for
  the detours of detailed routing.

``pc_cbuf_in`` then misses by 0.202 ns (TNS -70.9 ns) on a 1.9 mm core, and every one of its
853 failing endpoints is an output port: ``head_hdr`` (746 bits, -0.20 ns at worst),
``head_cell`` (96, -0.14 ns) and ``head_valid`` (11, -0.15 ns). The clock tree is 11 levels
deep and reaches its sinks after 1.0 to 2.1 ns, and the block still holds 11,112 hold cells. The
worst path runs from ``u_queue.head_slot[4]`` (clock 1.82 ns late, clock to output 0.34 ns)
through a chain of inverters and the slot multiplexer (``mux2_2``, 0.38 ns) and the output
buffer to ``head_hdr[289]``, which must be valid 2.88 ns after the clock edge (70% of the
period left to the receiver, less the uncertainty). The logic takes only 1.26 ns, and the
clock tree takes the rest.

``pc_cbuf_out`` now meets the clock on a 1.6 mm core, with 0.533 ns to spare at the slow
corner. Repair left +0.49 ns after global routing and the extracted figure is +0.53 ns, so
the detours that cost 0.48 ns on the larger core are gone as well.

The head outputs of a queue are each a two-way multiplexer of the two header slots of
``pc_cbuf_queue``, selected by ``head_slot``. Removing the miss of ``pc_cbuf_in`` needs RTL
that drives ``head_hdr``, ``head_cell`` and ``head_valid`` straight from registers, for
instance a head slot that is always slot 0, refilled from slot 1 when the head leaves. A
shorter clock tree would help the port paths on both sides, but the macro read paths (such
as the one that failed in ``pc_cbuf_out``) rely on the registers being clocked about 1 ns
after the macros.

The head outputs now come from flops of their own (Cell buffer, Tag SECDED and registered
head outputs), and the layout of ``pc_cbuf_in`` on ``15d4570`` meets the clock at both
corners (the row above).

PDK DRC
~~~~~~~

``make drc-pc_fc NPROC=2`` ran the PDK's own DRC deck on the ``pc_fc`` layout of commit
``c2a2169`` in full: the density check, the 36 rule tables and the remaining rules
(``sg13g2_maximal``). It took 50 minutes, of which 46 for the remaining rules on one thread.
It finds only the global density minimums, each failed once: Activ below 35% (AFil.g),
Metal1 to Metal5 below 35% (M1.j to M5.j) and TopMetal1 and TopMetal2 below 25% (TM1.c,
TM2.c). The flow puts no fill shapes into a block, so these are left to the chip.

``make drc-pc_ltx NPROC=1`` on the ``pc_ltx`` layout of ``c2a2169`` ran the rule tables in
one pass, whose findings are written only at its end, and was stopped after 36 minutes with
nothing found yet.

On the final ``pc_cbuf_out`` layout (the row above, with its 13 macros) we ran the deck in
three make calls on commit ``1642d43``, two at a time, each in two parts:

- ``make drc-pc_cbuf_out NPROC=2``, the whole deck, which started the density check and the
  remaining rules,
- the same target with ``DRC_ARGS`` set to every rule table, last table first, on a copy of
  the GDS in another build folder,
- after we stopped the first call 32 minutes in, the same target with ``DRC_ARGS`` set to
  the tables ``metal1``, ``via1``, ``metaln``, ``cont``, ``activ`` and ``gatpoly``.

Each table part loads the GDS and derives its layers again, which took up to 7 minutes of
every part on the loaded machine. These tables finished, with no finding:

==================  ===============  =========
Table               Rules reported   Minutes
==================  ===============  =========
``pin``                           9        8.6
``offgrid``                     193       35.7
``forbidden``                    11        2.3
``vian``                          9        2.7
``lbe``                           6        1.8
``mim``                           2        1.9
``copperpillar``                  4        2.2
``via1``                          3        5.4
``metal1``                        6        9.9
``metaln``                       24        8.3
``cont``                          9       10.3
``activ``                         2        3.7
==================  ===============  =========

We stopped the runs at 12:50 UTC. The other 25 tables
did not finish, among them ``angle`` after 43 minutes and ``gatpoly``, which had started.
The density check had worked through the global minimums (AFil.g to M5.k) and reached the
Metal1 fill rules after 28 minutes, and the remaining rules ran for 32 minutes. Both write
their findings only at their end, so none of theirs is known. On ``pc_fc`` the remaining
rules alone took 46 minutes, on about a twentieth of this die area. An earlier run of the
whole deck on the first ``pc_cbuf_out`` layout was stopped after 55 minutes, still in the
density check, once the second layout had replaced it.

Whole switch
~~~~~~~~~~~~

We laid out the whole switch flat on commit ``b7e89b7``. ``make synth NPROC=3`` gave
1,208,037 cells with 167,766 registers and 232 SRAM macros on 38.44 mm2, and misses the clock
by 0.86 ns in the layout estimate, on the path from the CAM of output queue 7
(``u_cam.copy_q``) to its parent marks. It took 11 minutes and 3.9 GB. ``make
layout-pc_switch NPROC=3`` then laid out that netlist with the placer's timing and
routability passes off and no repair after global routing (``syn/config.mk``). The die is
9.84 mm on a side (96.8 mm2), and macros and cells fill 42% of the core.

The flow's own logs give the wall time and the peak memory of each stage, and a sample of
the memory every 30 s gives it at each stop. Both runs shared the machine with the jobs of
other blocks, at a load of about 23.

===================================  ============  ===========
Gate-level simulation
---------------------

``make gls-UNIT`` synthesizes the unit once for each value of ``PORT`` that its testbench
uses, with ``syn/pc_unit.sdc``, and simulates the netlists in the four-state simulator with
the kit's cell models and no timing. ``dv/gls/wrap.py`` wraps them in a module with the
unit's own name and ports, so the testbench is the one that runs on the RTL. The unit's
bound checker is left out because it reads internal signals. Where a testbench flips a
stored bit through a RAM wrapper of the unit (``pc_ram_flip``), the wrapper module holds a
block of the same name and path, which flips the bit in the SRAM model inside the netlist,
so these fault cases run on the netlist as well. Every register starts unknown, and the
wrapper fails the run in either of these cases:

- A register that synthesis built with a synchronous set or clear is still unknown in the
  first cycle after ``rst_n`` rises.
- A control output (a valid, ready, request, acknowledge, busy, eligible or change flag, a
  link state, retrain, interrupt or error response) is unknown in any cycle after reset.

A copy of the ``pc_fc`` netlist in which one reset register holds its own value fails both
checks. Data outputs are left to the compares of the testbench, and a compare with ``==``
lets an unknown value pass, so an unknown data word is not always caught. The runs below
used seed 1 on commit ``c2a2169``, but for ``pc_ltx`` on ``e337e4a``, both with the RTL of
``1e7c8b6``, and ``pc_lrx`` on ``b7e89b7``.

===========  ===========  =========  =========================================================
Unit         Testbench    PORT       Result
===========  ===========  =========  =========================================================
pc_fc        fc           0, 1       1,898,222 checks passed
pc_lrx       link         2, 5       340,025 checks passed
pc_ltx       link         2, 5       344,751 checks passed, replay-buffer bit flips among them
pc_alloc     alloc                   56 tests passed
pc_xbar      xbar                    6 tests passed
pc_notify    notify                  6 tests passed, on ``3d3d2e4``
pc_ras       csr                     149,125 checks passed
pc_csr       csr                     149,125 checks passed
===========  ===========  =========  =========================================================

The notification bus testbench was rewritten for the registered ready of the bus, after
which it passes in the four-state simulator on the RTL (``make sim4-notify``) and on the
netlist (``make gls-pc_notify``), both on ``3d3d2e4``, and the unit is back in ``make gls``.
The link testbench ran for 2 hours and 13 minutes on the two ``pc_ltx`` netlists, on a
machine whose load stood at about 30. ``make gls-pc_lrx`` took 27 minutes on ``b7e89b7``,
synthesis of both netlists included, at a load between 12 and 21. The link testbench
therefore runs on a netlist at its full length, and it has no shorter gate-level mode.

The other units have no run on a netlist:

- ``pc_cbuf``: its testbench reads about twenty internal signals of the buffer (the scrub
  state, the pop and push strobes, the owned flags of the free list, the reserved count),
  reads the SRAM model arrays behind the RAM wrappers and forces ``free_valid`` and
  ``free_count``. A netlist keeps few of those nets under their names, and a force on a net
  of the wrapper module would not reach the netlist.
- ``pc_inq`` and ``pc_outq``: their testbenches read and force internal signals as well
  (13 and 25 paths into the unit, among them the buffer fault and the marker's idle test),
  and they corrupt one copy of a CAM or overflow entry by writing its flip-flops. A
  flip-flop of the cell library holds its state in a primitive that a testbench cannot
  write, so these cases need another way in, such as forcing the D input of the flop for
  one clock edge.
- The top-level harness binds its monitor and its fault code into the internal interfaces
  of ``pc_switch`` and reaches into the simulated RTL to inject faults. None of these
  exist in a flat netlist, so the switch netlist runs under a testbench of its own
  instead (see Whole switch).

We synthesized ``pc_inq`` for ``PORT=3``, the port of its testbench (65,341 cells, 9,293
registers) and looked up the 13 paths of its testbench in the netlist. Five are flop
outputs that keep their RTL names: ``u_head.expired``, ``drop_counted``, ``avail_cells``,
``u_cbuf.fault`` and the CAM copies ``u_cam.copy_q``. The wrapper could mirror these under
the same paths, and the copy corruption could force the D input of one copy flop for one
edge. The other eight are combinational nets that synthesis removes: ``u_head.droppable``,
``walk_valid``, ``u_xfer.discard_taken``, ``buf_ready``, ``side_busy``, ``buf_flush``,
``u_iso.u_marker.parent_idle`` and ``u_iso.blocked``. Of these, ``droppable`` only feeds
a cover count, ``blocked`` can be read from ``obs.in_blocked`` instead, and
``parent_idle`` is forced for one fault case, which a netlist run would have to leave out.
The testbench model predicts the unit from the other five, so ``pc_inq`` needs them on its
``obs`` port before its testbench can run on a netlist. That is an RTL change, and none
was made for it.

The input-size ``pc_cbuf`` (``CELLS=256``, ``NQ=12``, ``UNIT=3``, 43,105 cells, 6,761
registers) fares worse. Of the 18 signals that its testbench reads inside the buffer, five
are flops kept under their names (``u_free.owned``, ``u_free.read_pointer``,
``u_data_scrub.state``, ``u_data_scrub.row`` and ``release_line``). The other 13 are not
in the netlist under their names. Most are strobes and selects that synthesis removes,
among them the forced ``free_valid`` and ``free_count``, and one is the register
``reserved_cells``. The SRAM model arrays and conflict counts survive, because the macros
are our own models inside the netlist, but only under an escaped instance name such as
``\u_data.g_column[0].g_used.g_sram.u_sram``, not under the RTL path that the testbench
uses.

Whole switch
~~~~~~~~~~~~

``dv/gls/switch_tb.sv`` instantiates ``pc_switch`` alone and drives each of its eight ports
with an endnode of the top-level harness, through a PHY channel of 8 cycles each way. The
endnodes, their link protocol, CRCs and framing are the C++ of ``dv/fabric``, which the
testbench calls through a DPI shim (``dv/gls/switch_partner.cpp``). Nothing in it reads a
signal inside the switch, so the same testbench runs on the RTL (``make sim4-switch``, bound
checkers included) and on the synthesized netlist of the whole switch (``make gls-switch``,
wrapped by ``dv/gls/wrap.py`` like a unit). Endnode n sits on port n, so the route of a
packet is its destination as one turn. The run has three steps:

- Reset for 16 cycles, after which every link must come up within 4,000 cycles. An APB
  read of ``ID``, whose setup phase is the first cycle after reset, must return its value.
- Idle latency. One packet for each of the 56 ordered pairs of ports, sent alone with 64
  idle cycles after its delivery. Every third packet has one payload word, every third 32,
  and the rest a drawn length. The header latency is the cycle in which the header word is
  on ``tx_data_o`` less the cycle in which it was on ``rx_data_i``, and it must not exceed
  24 cycles.
- Uniform traffic. ``SWITCH_PACKETS`` packets (400 unless set) at a load of 0.6 from every
  endnode, each to a drawn other endnode with a drawn length of 1 to 32 words. The run
  fails if no packet is delivered for 20,000 cycles.

Every expected value comes from the endnodes' own record of what they sent and from the
route table, never from the switch. The checks at the ports are these:

- Every packet leaves on the port that the low turn of its route names, with the route
  shifted by one turn, and it is delivered exactly once, at that endnode.
- Length, flow sequence, payload words and CRC-32 are those sent.
- The packets of one input and output pair arrive in the order in which they were sent.
- The port monitors of the harness check the bring-up words, the CRC of every control
  word, the credit limits and the ACK and credit spacing at every port. The endnodes see
  no receive error, and the switch never passes a credit limit.
- From the first clock edge with ``rst_n`` high, every word on ``tx_data_o`` and every
  control output (``tx_ctrl_o``, ``phy_retrain_o``, ``pready_o``, ``pslverr_o``,
  ``irq_o``) must be known in every cycle. A link carries a word in every cycle, so every
  cycle of ``tx_data_o`` counts as valid. ``prdata_o`` must be known when the APB read
  completes. On the netlist, the wrapper's register check of the units applies as well.

Two copies show that an unknown value after reset fails the run. In a copy of the RTL in
which ``pc_fc`` leaves ``own_resume`` out of its reset, the INIT words carry an unknown
resume flag, and ``make sim4-switch`` fails on the unknown words on ``tx_data_o``.
In a copy of the wrapped netlist in which the ``own_resume`` flop of port 0 holds its own
value, the wrapper reports the register, the testbench the unknown word, the port monitor
an INIT with a bad CRC, and link 0 never comes up.

Every run below has the RTL of ``b7e89b7``. The netlist is the one of synthesis, not the
routed one, because the whole switch is laid out unit by unit. The testbench of ``d67939f``
and ``4f31d80`` read ``ID`` only once the links were up, which ``4e8b492`` moved to the first
cycle after reset.

===============  =======  ====  =======  =======  =======  ======  ==============================
Target           Design   Seed  Commit   Packets  Idle     Port    Result
                                                  latency  checks
===============  =======  ====  =======  =======  =======  ======  ==============================
``sim4-switch``  RTL      1     4e8b492  456      17       2,736   pass, 2.7 minutes, 1.4 GB
``gls-switch``   netlist  1     4e8b492  456      17       2,736   pass, 3.8 minutes, 2.7 GB
``sim4-switch``  RTL      2     d67939f  1,056    17       6,336   pass, 3.9 minutes, 1.5 GB
``gls-switch``   netlist  2     d67939f  1,056    17       6,336   pass, 6.0 minutes, 3.0 GB
``gls-switch``   netlist  3     4f31d80  3,056    17       18,336  pass, 8.2 minutes, 2.9 GB
===============  =======  ====  =======  =======  =======  ======  ==============================

Packets counts the 56 single packets and those of uniform traffic (``SWITCH_PACKETS`` of
400, 1,000 and 3,000). Idle latency is the worst of the 56 single packets, in cycles. Port
checks counts six checks for each packet (output port, route, delivered once, destination,
contents and order), and the testbench adds eight of its own. Under uniform traffic the
header latency was 31.1 cycles on average and 123 at worst with seed 1, 35.7 and 135 with
seed 2, equal on both designs, and 35.6 and 174 with seed 3. Times are wall times of the
simulator alone. The harness's idle-latency scenario measures up to the first payload
word, one cycle after the header, and so reports 18 cycles for the same switch.

Synthesis of the switch for ``make gls-switch`` (``NPROC=2``) gave 1,208,037 cells and
167,766 registers, 42,863 of them with a synchronous set or clear. It took 16 minutes and
3.8 GB. The wrapper takes two minutes to write, because the netlist file holds 177 MB. One
run of the netlist stopped inside the simulator after bring-up and went on in a much slower
mode, growing to 7.1 GB until the machine ran out of memory. The same command passed on
every other run, so a rerun is the remedy, and a netlist run should not share the machine
with another large job.

Timing closure
--------------

We measure every unit alone and the whole switch with one clock at the slow corner. Slack is
the synthesis estimate of the layout (the figure that fails ``make synth``), in ns.

Unit budgets
~~~~~~~~~~~~

Until the unit budgets of the specification (Timing at unit boundaries), a unit alone was
synthesized with a third of the period at each port, like the switch top. These are the
figures of ``make synth-units NPROC=2`` on commit ``a5ca8dc`` with those budgets.

==============  ==========  =========  =======  ================================================================
Block           Cells       Registers  Slack    Latest path
==============  ==========  =========  =======  ================================================================
pc_lrx               1,872        366    +0.06  ``crc_state[4]`` to ``crc_state[17]``
pc_ltx              15,318      3,300    +0.12  ``link.link_up`` to ``u_end_table.memory[16][6]``
pc_fc                2,645        458    +0.07  ``ctl.cw_body[9]`` to ``tx_room[5]``
pc_inq              52,501      6,803    -6.07  ``u_cbuf.u_free.owned[255]`` to ``u_cbuf.err[8]``
pc_outq             70,648     10,334    +0.09  ``u_cbuf.u_link`` SRAM read data to ``u_cbuf.u_queue.u_scrub.entry[1]``
pc_cbuf_in          32,442      4,421    +0.25  ``u_read.u_fifo.read_ptr[0]`` to ``rd_bad``
pc_cbuf_out         19,924      2,561    +0.14  ``u_read.u_fifo.read_ptr[1]`` to ``rd_row[59]``
pc_alloc            55,679      2,960    +0.11  ``req[7].head_route[63]`` to ``g_output[6].u_output.headroom[30]``
pc_xbar             15,141      1,728    +0.40  ``beat_in[3].port[0]`` to ``head_ready_q[63]``
pc_notify              457         47    +0.30  ``req[0].valid`` to ``req[5].ready``
pc_ras              10,012      2,241    +0.93  ``event_q[33]`` to ``ras.err_pulse``
pc_csr              19,460      3,335    +0.06  ``paddr_i[9]`` to ``count_bytes_q[27]``
==============  ==========  =========  =======  ================================================================

The whole switch misses by 1.12 ns in the estimate of ``make synth NPROC=3`` on the same
commit, on a path from ``phy_link_up_i[6]`` to ``g_port[6].u_outq.u_free.flush[44]``. These
are its ten worst endpoints in the timing of the whole netlist, which has longer wires and
less repair than the estimate.

==  ================================================  ================================================  =======
#   Startpoint                                        Endpoint                                          Slack
==  ================================================  ================================================  =======
1   ``g_port[4].u_lrx.ctl.cw_body[0]``                ``g_port[4].u_fc.tx_room[0]``                     -2.98
2   ``g_port[4].u_lrx.ctl.cw_body[0]``                ``g_port[4].u_fc.tx_room[3]``                     -2.98
3   ``g_port[4].u_lrx.ctl.cw_body[0]``                ``g_port[4].u_fc.tx_room[4]``                     -2.98
4   ``g_port[4].u_lrx.ctl.cw_body[0]``                ``g_port[4].u_fc.tx_room[5]``                     -2.98
5   ``g_port[4].u_lrx.ctl.cw_body[0]``                ``g_port[4].u_fc.tx_room[6]``                     -2.98
6   ``g_port[4].u_lrx.ctl.cw_body[0]``                ``g_port[4].u_fc.tx_room[8]``                     -2.98
7   ``g_port[4].u_lrx.ctl.cw_body[0]``                ``g_port[4].u_fc.tx_room[12]``                    -2.98
8   ``g_port[4].u_lrx.ctl.cw_body[0]``                ``g_port[4].u_fc.tx_room[14]``                    -2.98
9   ``g_port[3].u_outq.u_cam.copy_q[1]``              ``g_port[3].u_outq.u_iso.mark_parent[0][1]``      -2.97
10  ``g_port[3].u_outq.u_cam.copy_q[1]``              ``g_port[3].u_outq.u_iso.mark_parent[1][1]``      -2.96
==  ================================================  ================================================  =======

The worst path runs from a received credit word of the receiver into the transmit room of
flow control, across a registered boundary. The next runs from the CAM of an output queue
into its marks, inside that unit.

Same-cycle shares
~~~~~~~~~~~~~~~~~

We took the shares of the specification from the unit netlists above. Each was timed with
ideal clocks and wire loads by fan-out, before repair, as synthesis reports its worst paths,
with the ports of one signal group given no external delay. The figure is the time that the
unit takes from the clock edge to the port (sender) or from the port to the setup of a
register (receiver), in percent of the 10.417 ns period. Since these netlists were built for
67% at every port, a figure above 67% already missed there.

=============================================  ======================  ======================  ========
Signals                                        Sender                  Receiver                Shares
=============================================  ======================  ======================  ========
``room.grant_*``                               ``pc_alloc`` 26%        ``pc_outq`` 76%         25/75
``req.head_*``                                 ``pc_inq`` 38%          ``pc_alloc`` 65%        35/65
``req.head_busy``, ``req.grant_*``             ``pc_alloc`` 26%        ``pc_inq`` 119%         25/75
``pkt.valid``, ``pkt.sop``, ``pkt.cells``      ``pc_outq`` 8%          ``pc_ltx`` 61%          30/70
``pkt.ready``                                  ``pc_ltx`` 24%          ``pc_outq`` 70%         30/70
``bufstat.avail_cells``                        ``pc_inq`` 5%           ``pc_fc`` 71%           25/75
``bufstat.promised_cells``                     ``pc_fc`` 3%            ``pc_inq`` 62%          30/70
=============================================  ======================  ======================  ========

The grant paths into ``pc_outq`` end in the flush count of ``pc_outq_free`` (76% from
``grant_q``), and those into ``pc_inq`` end in the bad-head records and the buffer's error
register (110% from ``grant_valid``, 119% from ``head_busy``). No split of the period holds
the second, so ``pc_inq`` must shorten it. The receiver gets the larger share wherever the
sender drives from registers today.

With the unit budgets
~~~~~~~~~~~~~~~~~~~~~

Under the unit budgets only ``pc_lrx``, ``pc_ras`` and ``pc_csr`` meet the clock (slacks in
Synthesis results). A path from an input port straight to an output port cannot meet the
registered budgets (30% + 70%), and most of the misses are of that kind. These are the
latest paths of the others.

==============  ======================================================================
Block           Latest path
==============  ======================================================================
pc_ltx          ``link.tx_room[4]`` to ``link.charge_valid``, port to port
pc_fc           ``bufstat.xoff_req`` to ``bufstat.xoff_ack``, port to port
pc_inq          ``u_cbuf.u_free.owned[253]`` to ``u_cbuf.err[8]``
pc_outq         ``u_cam.copy_q[32]`` to ``room.cam_entry[0]``, 46% behind the register
pc_cbuf_in      ``u_read.u_fifo.read_ptr[0]`` to ``rd_bad``
pc_cbuf_out     ``u_read.u_fifo.read_ptr[1]`` to ``rd_bad``
pc_alloc        ``room[4].cam_change`` to ``req[5].grant_discard``, port to port
pc_xbar         ``beat_in[3].port[2]`` to ``beat_in[3].ready``, port to port
pc_notify       ``req[1].valid`` to ``req[0].ready``, port to port
==============  ======================================================================

Timing the netlists of the table before with every port at zero delay shows these paths
from an input port to an output port, which the unit budgets refuse:

- ``pc_fc``: ``bufstat.xoff_req`` to ``bufstat.xoff_ack``, and ``phy_link_up_i`` to
  ``link.cw_req``. The second also breaks the rule that a top-level input is registered
  before any logic.
- ``pc_ltx``: ``link.tx_room`` to ``link.charge_cells`` and ``link.charge_valid``, and
  ``ctl.nak_req`` to ``link.cw_ack``, ``pkt.ready`` and ``ctl.ack_sent``.
- ``pc_alloc``: ``cfg.port_fence`` and ``room.cam_change`` to ``req.grant_discard``.
- ``pc_outq``: ``cfg.port_rst`` to ``room.ready`` and ``pkt.valid``.
- ``pc_xbar``: ``beat_in.port`` to ``beat_in.ready``. ``pc_notify``: ``req.valid`` to
  ``req.ready``.

The cell buffer is a unit of its own here, so its read outputs (``rd_bad``, ``rd_row``) get
the registered budget. They feed the queue logic inside ``pc_inq`` and ``pc_outq``.

After the registered boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are the figures of ``make synth-units NPROC=4`` and ``make synth NPROC=4`` on commit
``7200bfd``, with the unit budgets, after the link units, flow control, the notification bus
and the register block moved to flop-to-flop boundaries, the allocator and output queues to
two-phase changes and registered crossbar grants, the input queues to a two-stage
allocation, and the cell buffer to registered head cells and the chain check.

==============  ==========  =========  ========  =======  ==============================================================
Block           Cells       Registers  Area mm2  Slack    Latest path
==============  ==========  =========  ========  =======  ==============================================================
pc_lrx               1,895        366     0.036    +0.22  ``crc_state[0]`` to ``crc_state[24]``
pc_ltx              17,156      3,688     0.535    +0.30  ``cfg.ack_timeout[2]`` to ``tx_data_o[58]``
pc_fc                2,594        477     0.043    -0.23  ``bufstat.xoff_req`` to ``bufstat.xoff_ack``, port to port
pc_inq              66,567      9,310     2.277    -8.13  ``u_cbuf.u_free.owned[254]`` to ``u_cbuf.err[8]``
pc_outq             77,708     11,424     2.223    -0.42  ``cfg.port_rst[0]`` to ``pkt.valid``, port to port
pc_cbuf_in          45,196      6,788     1.977    -2.29  ``u_read.u_fifo.read_ptr[0]`` to ``rd_row[50]``
pc_cbuf_out         26,278      3,645     1.433    -2.20  ``u_read.u_fifo.read_ptr[1]`` to ``rd_row[127]``
pc_alloc            45,450      3,088     0.579    -1.36  ``cfg.port_rst[4]`` to ``req[3].grant_discard``, port to port
pc_xbar             16,598      1,888     0.234    +0.04  ``order_read[13]`` to ``beat_in[6].ready``
pc_notify            1,777        367     0.031   +0.003  ``req[0].valid`` to ``bcast_prefix[17]``
pc_ras              10,360      2,284     0.186    +0.02  ``event_q[34]`` to ``ras.err_pulse``
pc_csr              19,644      3,401     0.316    +0.08  ``write_addr_q[5]`` to ``ras.cap_clear``
pc_switch        1,219,467    166,454    38.488    -1.67  ``g_port[4].u_outq.u_slots.slot_valid[0]`` to ``g_port[4].u_outq.u_pick.sel_hol``
==============  ==========  =========  ========  =======  ==============================================================

Six units now meet the clock alone with the budgets they have in the switch (``pc_lrx``,
``pc_ltx``, ``pc_xbar``, ``pc_notify``, ``pc_ras``, ``pc_csr``), against three before. The
whole switch misses by more than before (1.67 ns against 1.12 ns), because the paths that
held it moved rather than went away. These are its ten worst endpoints in the timing of the
whole netlist.

==  ================================================  ================================================  =======
#   Startpoint                                        Endpoint                                          Slack
==  ================================================  ================================================  =======
1   ``g_port[4].u_outq.u_slots.slot_valid[0]``        ``g_port[4].u_outq.u_pick.sel_hol``               -3.06
2   ``g_port[4].u_outq.u_slots.slot_valid[0]``        ``g_port[4].u_outq.u_pick.sel_discard``           -2.93
3   ``g_port[4].u_outq.u_slots.slot_valid[0]``        ``g_port[4].u_outq.u_pick.u_pick.after_last[3]``  -2.76
4   ``g_port[4].u_outq.u_slots.slot_valid[0]``        ``g_port[4].u_outq.u_pick.u_pick.after_last[4]``  -2.74
5   ``g_port[4].u_outq.u_slots.slot_valid[0]``        ``g_port[4].u_outq.u_pick.u_pick.after_last[2]``  -2.73
6   ``g_port[4].u_outq.u_slots.slot_valid[0]``        ``g_port[4].u_outq.u_pick.sel_q[1]``              -2.66
7   ``g_port[4].u_outq.u_slots.slot_valid[0]``        ``g_port[4].u_outq.u_pick.sel_q[0]``              -2.65
8   ``g_port[4].u_outq.u_slots.slot_valid[0]``        ``g_port[4].u_outq.u_pick.u_pick.after_last[0]``  -2.63
9   ``g_port[4].u_outq.u_slots.slot_valid[0]``        ``g_port[4].u_outq.u_pick.u_pick.after_last[1]``  -2.63
10  ``g_port[3].u_outq.u_slots.slot_valid[0]``        ``g_port[3].u_outq.u_pick.sel_hol``               -2.60
==  ================================================  ================================================  =======

The worst paths are now inside the output queues, from the start slots into the head
select, where the transmitter's credit and replay rooms (``pkt.room_cells``,
``pkt.room_words``, from flops of ``pc_ltx``) also arrive, and the CRC-32 of ``pc_lrx``
behind its new input register (``word_data`` to ``crc_state``, -2.52 ns). The cross-unit
paths of the list before (received credit word into the transmit room, CAM into the marks)
are gone from the twenty worst. What holds each unit:

- ``pc_inq``: paths inside its cell buffer (ownership bits into the error register), then
  port reset, fence and grant inputs into the bad-head records and the granted-cell count.
- ``pc_cbuf_in``, ``pc_cbuf_out``: the read outputs are corrected by SECDED after the read
  FIFO, and get the registered budget although they face only logic inside the queue unit.
- ``pc_alloc``, ``pc_outq``, ``pc_fc``: paths from an input port straight to an output port
  (port reset into ``grant_discard`` and ``pkt.valid``, ``xoff_req`` into ``xoff_ack``).

Link, flow-control and notification units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three units were fixed next, each checked alone with ``make synth-BLOCK NPROC=2``:

- ``pc_fc`` formed ``xoff_ack`` from ``xoff_req`` through one gate, a path from an input port
  to an output port that the registered budgets (30% and 70% of the period) cannot hold. The
  acknowledge is now a flop, set in the cycle after a request is seen and held for one cycle.
  The input queues hold a request until it is taken, so the flop never acknowledges a request
  that has gone, and the word taken is the one shown with the acknowledge. That word goes
  straight into the word register when the XOFF queue is empty, so a lone XOFF still reaches
  ``tx_data_o`` four cycles after its request. Requests that follow one another are taken one
  every second cycle, which adds three cycles to the XOFF round trip when three other words
  are owed (see Input SAQ in the specification).
- ``pc_lrx`` unrolled the bit-serial CRC-32 into a chain of about 25 XOR gates from
  ``word_data`` to ``crc_state``. The update is now split by linearity: the word's share is
  formed from the input register and registered beside ``word_data``, and the state's share
  is a tree of parity gates. The check at END still uses the state of the same cycle, so the
  receiver's latency does not change.
- ``pc_notify`` encoded its one-hot grant into an index and decoded it again to select the
  winner's event, behind the request valids that arrive at 30% of the period. The one-hot
  grant now selects with AND-OR gates.

=============  ============  ===========  ================================================
Block          Slack before  Slack after  Latest path after
=============  ============  ===========  ================================================
pc_fc                 -0.23        +0.13  ``cfg.credit_window[1]`` to ``adv_limit[2]``
pc_lrx                +0.22        +1.85  ``expected_seq[7]`` to ``ctl.ack_seq[7]``
pc_notify            +0.003        +0.83  ``req[6].valid`` to ``bcast_xon``
=============  ============  ===========  ================================================

The figures before are from commit ``1e7c8b6``, whose RTL of these units is that of
``7200bfd``, and the figures after from commit ``53275ba``. In ``pc_lrx`` the CRC-32 paths
left the twelve worst, whose last is the header CRC-16 check (``in_data`` to
``word_crc_ok``, +2.60). The unit grew from 1,895 to 2,113 cells for the parity trees and the
32 flops of the word's share. ``pc_ltx`` keeps its +0.30.

``make synth NPROC=2`` on commit ``ebd7803`` (the same RTL) gives 1,212,453 cells, 166,686
registers, 38.43 mm2 and -1.61 ns for the whole switch, against -1.67 ns before. The CRC-32
of ``pc_lrx`` has left the twenty worst endpoints of the timing of the whole netlist, which
now run from -3.18 to -2.61 ns. They are the output queues' start slots into the head select,
as before, and one path of ``pc_fc`` that the unit alone meets: the staged credit limit into
the transmit room (``credit_value`` to ``tx_room``, -2.61 ns on port 7). That path subtracts
the charge twice in series, and registering the first difference with the staged limit would
remove one subtraction.

We then registered that first difference. In the cycle in which a limit is staged, flow
control also registers the limit less the charge counted before that cycle (``credit_gap``)
and the cells of a START reported in that cycle. When the counters restart in that cycle, the
limit itself is taken instead. The room of the next cycle is that gap less the two charges,
or the kept gap (``tx_gap``, limit less charge) less the current charge, so each candidate
needs one subtraction and the raise of the limit only selects. A limit still reaches the room
two cycles after the receiver decoded it, and a START's charge still shows in the next cycle,
so the room never counts cells that were already spent. ``make synth-pc_fc NPROC=2`` gives
2,750 cells, 515 flops and +0.09 ns on commit ``88448e2``, against 2,581 cells, 478
flops and +0.13 ns on commit ``47a62c6``. The latest path is still ``cfg.credit_window[1]``
to ``adv_limit``. Before repair ``tx_room[7]`` stood at -0.30 ns from ``credit_value``
among the unit's twenty worst endpoints, and it has now left them. The whole switch has not
been synthesized again.

Input queues without port-to-port paths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We timed the ``pc_inq`` netlist from every input port to every output port, with no
external delay at either end and the monitor ports left out. On commit ``1e7c8b6`` these
pairs had a combinational path:

- ``cfg.port_rst`` to the beat outputs, ``hdr_accept``, ``hdr_busy``, ``head_valid`` and
  ``xfer_done``, and ``rst_n`` to ``xfer_done``;
- ``cfg.port_fence`` to ``head_eligible`` and ``hdr_accept``;
- ``req.head_busy`` to ``head_valid``, through the start of a buffer flush;
- ``beat.ready`` to ``xfer_done``.

Two rounds took every one of them away except the port reset into the beats. The unit keeps
every ordering rule, and the latency and XOFF round-trip tables are unchanged, because none
of the added cycles lies on the header path or the Xoff path.

- The heads, the header responses and the eligibility see a port reset or a fence from a flop,
  a cycle after it is set. The allocator grants nothing to a port in reset or fenced in that
  cycle or the next, and the receiver is in reset with the port, so no grant or packet can
  meet the stale heads. A header answered in the first fenced cycle is accepted and then
  discarded at its head.
- ``xfer_done`` comes from the count of owed reports, a cycle after the eop beat.
- A head to be dropped becomes a candidate in one cycle, under the rule of the specification
  (ineligible for two cycles, not busy, not dequeued), and is dropped from a flop in the next.
  The grant and ``head_busy`` then only select between a grant and a registered drop, so the
  dequeue into the bad-head records, the timers and the granted-cell counts is a short mux.
- The buffer flush starts in the cycle after the allocator was quiet, from a flop.
- The bad-head records match the queue heads from flops, and the dequeue only picks the
  record to clear. The trailer record forms both outcomes of a dequeue of its own queue.
- A lost CAM entry refuses headers from a flop. A header commits on the match of the cycle
  before, so an entry lost by then and not freed in that cycle is the one that must refuse it.
- The longest match is chosen in lookup stage 1 and registered with the match vector.
- The room shown to flow control and used by the lookup is formed after zero, one and two
  reserves from flops, and the cells of a header in stage 1 take one subtraction more.
- The freed-cell counts leave out the port reset, which clears every count that takes them.

The port reset into the beats stays. The crossbar keeps, in the reset cycle, only a transfer
of which a beat has already moved, so the input must close a running transfer and start none
in that very cycle. Taking the reset from a flop would let a header beat move in the reset
cycle, which the crossbar drops from its order while the input still closes it, and the input
would then wait for a ready that never comes. The path is a two-input select behind the reset
port, but the registered budgets of 30% on each side leave it no time. Removing it needs the
reset to be known a cycle ahead at both ends, for example a registered "reset next cycle"
flag from the register block (the write is decoded a cycle before the reset takes effect),
or the crossbar taking the input's reset a cycle later.

``make synth-pc_inq NPROC=2`` on each commit:

===========  ==========  =========  ========  =======  ==========================================
Commit       Cells       Registers  Area mm2  Slack    Latest path
===========  ==========  =========  ========  =======  ==========================================
``1e7c8b6``      66,761      9,310     2.277    -7.67  ``u_cbuf.u_free.owned[253]`` to ``u_cbuf.err[8]``
``4a03c53``      67,234      9,332     2.281    -6.88  ``u_cbuf.u_free.owned[255]`` to ``u_cbuf.err[8]``
``a717d7c``      66,773      9,320     2.278    -8.85  ``u_cbuf.u_free.mark[255]`` to ``u_cbuf.err[8]``
===========  ==========  =========  ========  =======  ==========================================

The latest path is in the cell buffer in every run, and its figure moves by about 2 ns from
run to run, because synthesis aims the whole unit at what that path can reach. The queue logic
is therefore built slower than it could be. Timed in that netlist of ``a717d7c`` with the
unit budgets, the worst endpoints outside the cell buffer are:

============================================  ===============================  =======
Endpoint                                      Start                            Slack
============================================  ===============================  =======
``beat.eop``, ``beat.valid``, ``beat.wmask``  ``cfg.port_rst``, port to port   -2.11
``u_iso.u_marker.mark_blocked``               ``cfg.port_rst``                 -1.50
``reserve_base``                              ``cfg.port_rst``                 -1.40
``u_iso.req_shorter``, ``u_iso.req_exact``    ``notify.prefix``                -1.12
``pkt.hdr_accept``, ``pkt.hdr_busy``          ``u_cam.valid_q``                -1.07
``bufstat.xoff_prefix``                       ``u_iso.gap_count``              -0.93
============================================  ===============================  =======

Apart from the beats these run from flops or from registered boundaries, and would be timed
anew once the cell buffer meets the clock. The beat outputs also carry the read data of the
cell buffer (``rd_row``, ``rd_bad``), which leave its read FIFO through SECDED.

On commit ``a717d7c`` the unit testbench passes with seeds 1, 2 and 4, the eight input-queue
rows of the mutant table are all killed, and ``fabric-one-queue``, ``fabric-idle-single``
(worst idle latency 18 cycles) and ``fabric-port-reset`` pass. ``fabric-hotspot`` fails on
one output marker check of the reference model (switch 4, output 1, entry 0 still blocked a
cycle after the header of the last packet ahead of it left); its throughput check passes at
98.2%. The other fabric scenarios were not run.

Allocator and output queues on flops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both units missed the clock alone on paths from an input port straight to an
output port, which the unit budgets cannot hold (30% in and 25% or 30% out).
We removed every such path rather than shorten it:

- ``pc_alloc`` decides each grant from flops. The fence, the port reset, the
  output's ``ready`` and ``cam_change`` reach the grant a cycle late, and the
  held grant keeps the output queue number and the cells of every input in
  flops, so each grant field is one select behind the register.
- ``pc_outq`` applies a port reset a cycle after the register block, so a
  grant decided on the flag of the cycle before lands before the reset. A
  packet whose last word the transmitter took in that cycle went into the
  transmitter's reset and is reported as dropped. ``ready`` falls in the
  fault cycle, a cycle ahead of the flush, and the CAM entries go to the
  allocator from flops. A release is cancelled by a grant into its SAQ in
  the ``cam_change`` cycle, which the allocator can now make.
  ``cam_change`` is also raised in every cycle that takes a link XOFF,
  because an allocation writes its entry at the end of that cycle and the
  allocator sees the flag a cycle late.
- The head select of ``pc_outq`` compares the queue heads with a room left
  that is registered a cycle ahead. It is charged at once with the packet
  selected in that cycle, so only the transmitter's returns lag, and the
  lookahead count is registered the same way. The flush counts are formed
  for both outcomes of the transmitter's handshake, which then only selects.
- ``pc_xbar`` drops a grant whose input was in reset in the cycle before,
  because such a grant can now be made in the first cycle of the reset.

The grant decision and the head select keep their cycles. The same-cycle
table and ``syn/same_cycle.tcl`` are unchanged. Measured with ``make
synth-pc_alloc synth-pc_outq NPROC=2``, before on commit ``1e7c8b6`` and after
on commit ``835e87f`` (the RTL of ``938efdb``). The last two rows are ``make
synth-pc_outq NPROC=2`` on commit ``edd36d7``, which adds the flush counts,
and on commit ``f5bd570``, which raises ``cam_change`` for every link XOFF.
``pc_alloc`` did not change in those commits.

================  =========  ======  =========  ========  ======  =========================================================
Block             Commit     Cells   Registers  Area mm2  Slack   Latest path
================  =========  ======  =========  ========  ======  =========================================================
pc_alloc, before  1e7c8b6    45,450      3,088     0.579   -1.36  ``cfg.port_rst[4]`` to ``req[3].grant_discard``, port to port
pc_outq, before   1e7c8b6    77,282     11,424     2.220   -0.41  ``cfg.port_rst[0]`` to ``pkt.valid``, port to port
pc_alloc, after   835e87f    45,041      3,208     0.576  +0.007  ``g_output[1].u_output.grant_src_onehot[6]`` to ``room[1].grant_valid``
pc_outq, after    835e87f    77,513     11,684     2.235   +0.16  ``u_cbuf.u_free.owned[124]`` to ``u_cbuf.err[8]``
pc_outq, after    edd36d7    77,805     11,684     2.236   +0.24  ``u_cbuf.u_free.owned[125]`` to ``u_cbuf.err[8]``
pc_outq, after    f5bd570    77,584     11,684     2.231   +0.01  ``u_cbuf.u_queue.u_hdr_ram`` read data to ``u_cbuf.err[10]``
================  =========  ======  =========  ========  ======  =========================================================

Both units now meet the clock alone with their unit budgets. The latest path
of ``pc_alloc`` runs from the held grant's source flops through the check of
the blocked ports into ``room.grant_valid``, within the 25% share of the
sender. The latest path of ``pc_outq`` lies in its cell buffer, and its
slack moves between runs on paths that no change touched. Before repair,
the worst endpoints of ``pc_outq`` on ``f5bd570`` are the overflow table
copies (-1.21 ns, from the overflow copies themselves), as on ``1e7c8b6``
(-0.90 ns).
The head select (``sel_hol``, -1.62 ns from ``pkt.room_cells`` on
``1e7c8b6``) and the flush counts from ``pkt.ready`` (-1.15 ns on
``835e87f``) are no longer among its twenty worst.

We checked the synthesized netlists for paths through the unit by listing
the input ports in the combinational cone of every output port, cut at the
registers and RAM macros. On ``1e7c8b6`` the cones of ``pc_alloc`` hold
``cfg.port_rst``, ``cfg.port_fence``, ``room.ready`` and ``room.cam_change``
of every port, and that of ``pc_outq`` holds ``cfg.port_rst``. On the
netlists of the table after, no input port of either unit reaches an output
port, also on the netlist of ``f5bd570``.

``make synth NPROC=2`` on ``edd36d7`` gives 1,218,438 cells, 167,702
registers and 38.54 mm2, and misses the clock by 1.79 ns in the layout
estimate (1.67 ns on ``7200bfd``). Since the clock is out of reach,
synthesis aims at what it can reach, so only the worst paths are a finding.
In the timing of the whole netlist the worst endpoint is now at -2.41 ns,
against -3.06 ns before. The head select of the output queues and every
path of the allocator have left the twenty worst endpoints, which are:

- the CRC-32 of ``pc_lrx`` behind its input register (``word_data`` to
  ``crc_state``, -2.41 ns),
- the overflow table of ``pc_outq`` of port 7 (``u_iso.ovf_copy_q`` to
  ``u_iso.ovf_copy_q``, -2.39 ns), where an XOFF's exact-match and free-slot
  search over the parity-checked copies decides the write enable of every
  copy,
- the transmit room of ``pc_fc`` (``credit_value`` to ``tx_room``,
  -2.36 ns).

The overflow table path lies inside ``pc_outq`` (-1.21 ns before repair in
the unit alone), and it is the path that still holds the output queues in
the whole switch. It needs the XOFF decision split from the copy write,
with the bypass that the next XOFF or XON of the same prefix needs, which
we have not made.

These runs covered the change:

- ``make lint`` and ``make elab`` pass on ``f5bd570``. The unit testbenches
  ``unit-alloc``, ``unit-alloc-s2`` and ``unit-xbar`` pass on ``938efdb``,
  and ``unit-outq`` and ``unit-outq-s2`` on ``f5bd570``. The proof
  ``alloc`` is complete and the bounded proof ``xbar`` holds to depth 8, on
  ``938efdb``.
- The flush counts of ``edd36d7`` were proved equal to those of ``938efdb``
  by an equivalence check of ``pc_outq_free`` alone, which fails when one
  select is changed.
- On ``938efdb`` and again on ``f5bd570``, ``fabric-idle-single`` (18
  cycles at worst), ``fabric-one-queue`` (0.500 packets per cycle),
  ``fabric-line-rate`` (lowest 0.219 of 0.219 words per cycle for 1-word
  packets) and ``fabric-port-reset`` pass. The allocator and the output queues still take
  3 cycles each in their own testbenches, as on ``1e7c8b6``, so the cycle
  over the 17 of the test plan came with the earlier changes of the tree.
- ``fabric-hotspot`` on ``938efdb`` failed with 3 reference-model
  mismatches. Each was a grant in the cycle after an output allocation,
  which used the CAM without the new entry while the model checks each
  grant against the CAM of its cycle. Commit ``f5bd570`` raises
  ``cam_change`` for every link XOFF, so no grant is made in that cycle any
  more. ``fabric-hotspot`` was not run again on it.
- The mutant rows of the three units (``python3 dv/mutants/run.py --units
  alloc,outq,xbar --jobs 2``, started on ``edd36d7``) kill 14 rows, M31 is
  waived, and M52, M77 and M84 survive. M52 and M77 were open survivors
  before. M84 widens the headroom loop of ``pc_alloc_output`` past the last
  queue, whose extra write falls outside the array, so it is likely
  equivalent. That has not been proved.

Every unit after the second round
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This is the last ``make synth-BLOCK NPROC=2`` of each unit, on the commit that last changed
its RTL, so the table mixes commits. Slack is the layout estimate at the slow corner in ns.

==============  =========  ==========  =========  =======  ======================================================================
Block           Commit     Cells       Registers  Slack    Latest path
==============  =========  ==========  =========  =======  ======================================================================
pc_lrx          5ce1bcc         2,095        398    +1.87  ``expected_seq[7]`` to ``ctl.ack_seq[7]``
pc_ltx          7200bfd        17,156      3,688    +0.30  ``cfg.ack_timeout[2]`` to ``tx_data_o[58]``
pc_fc           88448e2         2,750        515    +0.09  ``cfg.credit_window[1]`` to ``adv_limit[5]``
pc_inq          e3a1786        65,945      9,293    -1.03  ``cfg.port_rst[0]`` to ``beat.valid``, port to port
pc_outq         f5bd570        77,584     11,684    +0.01  ``u_cbuf.u_queue.u_hdr_ram`` read data to ``u_cbuf.err[10]``
pc_cbuf_in      15d4570        53,500      8,922   +0.006  ``enq_valid`` through the bypass into the head copy
pc_cbuf_out     15d4570        28,416      4,619    +0.02  ``enq_valid`` into the free-list read pointer
pc_alloc        835e87f        45,041      3,208   +0.007  ``g_output[1].u_output.grant_src_onehot[6]`` to ``room[1].grant_valid``
pc_xbar         3d3d2e4        16,604      1,896    +0.01  ``order_read[14]`` to ``beat_in[7].ready``
pc_notify       3d3d2e4         1,795        367    +0.83  ``req[6].valid`` to ``bcast_xon``
pc_ras          7200bfd        10,360      2,284    +0.02  ``event_q[34]`` to ``ras.err_pulse``
pc_csr          7200bfd        19,644      3,401    +0.08  ``write_addr_q[5]`` to ``ras.cap_clear``
==============  =========  ==========  =========  =======  ======================================================================

Eleven of the twelve units meet 96 MHz alone with the budgets they have in the switch. The
crossbar and notification bus rows were measured again on ``3d3d2e4``, after the crossbar
began to drop a grant whose input was in reset in the cycle before. ``pc_inq`` misses by 1.03 ns
on its last path from an input port to an output port. The crossbar keeps, in the cycle of
a port reset, only a transfer of which a beat has already moved, so the input must close a
running transfer and start none in that very cycle. Removing the path needs a registered
flag from the register block that a port reset comes in the next cycle, or a crossbar that
takes the reset a cycle later.

``make synth NPROC=2`` on commit ``e3a1786``, which holds every change of this round but the
fenced receiver (which only removes logic from ``pc_lrx``), gives 1,206,103 cells, 167,766
registers and 38.42 mm2, and misses the clock by 1.26 ns in the layout estimate (1.67 ns on
``7200bfd``). These are its ten worst endpoints in the timing of the whole netlist. The ten
before are in After the registered boundaries.

==  ====================================================  ==========================================================  =======
#   Startpoint                                            Endpoint                                                    Slack
==  ====================================================  ==========================================================  =======
1   ``g_port[5].u_outq.u_cam.copy_q[29]``                 ``g_port[5].u_outq.u_iso.u_marker.mark_parent[2][0]``       -2.40
2   ``g_port[6].u_inq.u_cam.copy_q[103]``                 ``g_port[6].u_inq.u_cam.copy_q[25]``                        -2.34
3   ``g_port[1].u_ltx.next_seq[2]``                       ``g_port[1].u_ltx.tx_data_o[55]``                           -2.33
4   ``g_port[6].u_inq.u_cam.copy_q[103]``                 ``g_port[6].u_inq.u_cam.copy_q[7]``                         -2.30
5   ``g_port[5].u_outq.u_cam.copy_q[29]``                 ``g_port[5].u_outq.u_iso.u_marker.mark_parent[2][1]``       -2.30
6   ``g_port[0].u_ltx.next_seq[2]``                       ``g_port[0].u_ltx.tx_data_o[60]``                           -2.30
7   ``g_port[0].u_ltx.next_seq[2]``                       ``g_port[0].u_ltx.tx_data_o[48]``                           -2.28
8   ``g_port[7].u_outq.u_cam.copy_q[75]``                 ``g_port[7].u_outq.u_iso.u_marker.mark_parent[1][1]``       -2.27
9   ``g_port[1].u_ltx.next_seq[2]``                       ``g_port[1].u_ltx.tx_data_o[59]``                           -2.26
10  ``g_port[1].u_ltx.next_seq[2]``                       ``g_port[1].u_ltx.tx_data_o[62]``                           -2.26
==  ====================================================  ==========================================================  =======

The output queues' head select, the allocator, the CRC-32 of the receiver and the transmit
room of flow control have left the list. Three paths hold the switch now, each inside one
unit that meets the clock alone, where synthesis repairs them:

- the CAM of an output queue into the parent marks of its marker unit (``copy_q`` to
  ``mark_parent``), the longest-prefix search of a new entry's parent,
- the CAM of an input queue into its own copies (``copy_q`` to ``copy_q``), the parity
  check and repair of the two copies,
- the transmitter's sequence number into the CRC-16 of the word it sends (``next_seq`` to
  ``tx_data_o``).

With the clock out of reach synthesis stops repairing paths at some distance from the
worst, so each of these needs a shorter form in the RTL (a parent search registered a
cycle ahead of the mark, a repair decision registered before the copy write, the sequence
share of the CRC formed a cycle ahead) before the switch can meet 96 MHz.

Input queues at 96 MHz
~~~~~~~~~~~~~~~~~~~~~~

``pc_inq`` missed alone by 1.03 ns on the port reset into its beat outputs. We removed that
path, and then shortened the paths to its registered outputs that the layout found too long.

- The register block sends, beside each port reset, the value that the reset takes at the
  next edge (``cfg.port_rst_next``), decoded from its registered write. The input queues load
  it into a flop of their own, which equals ``cfg.port_rst`` in every cycle (checker
  assertion ``a_own_reset``). The beats see the reset from that flop, and so does every
  other use of the port's own reset in the unit. A reset still takes effect in the cycle
  after the APB write, and the crossbar is unchanged. We did not move the reset a cycle
  later in the crossbar, because that would change what a port reset does to a transfer
  in its first cycle.
- The fence of each queue head is registered with the output that its queue has in the
  next cycle, so the output select of a SAQ is off the path to ``head_eligible``. The
  checker compares it with the fence of the cycle before in every cycle
  (``a_head_fence``).
- The CAM still chooses one failing copy per cycle and reports it at once, but rewrites it
  in the next cycle from a registered choice, and leaves that entry out of the next choice
  so that it is reported once. The parity trees of the copies then no longer drive their
  write enables, which was the ``copy_q`` to ``copy_q`` path of the input CAM among the
  worst endpoints of the whole switch.
- The grant FIFO of the beats keeps its head entry (header, output and null flag) in
  registers loaded with the head pointer, so the beat outputs no longer wait for a select
  by the pointer.
- The bad-head flags are formed from the next records and packet numbers and registered.
- The bound check of a header in lookup stage 2 compares each SAQ reserve with the
  header's cells a cycle ahead, so ``hdr_accept`` and ``hdr_busy`` start from flops.
- The link XOFF and XON requests are chosen from the next state of the owed flags and gap
  counts and registered with their prefix, so ``xoff_req``, ``xoff_xon`` and
  ``xoff_prefix`` come straight from flops.

Every change keeps the cycle of every output. The unit testbench makes the same number of
checks with every seed before and after the last four, and the two new assertions hold in
it and in the fabric scenarios below.

``pc_cam`` also serves ``pc_outq``. Its events, entries and lookups keep their cycles there
too, and only the rewrite of a failing copy comes a cycle later, while lookups read the
good copy. A second fault in that one cycle, two flips in the good copy, would be copied
over the failing one unseen, where before it would have made the entry lost.

``make synth-pc_inq NPROC=2`` (on ``b7e89b7``) and the synthesis step of
``make pnr-pc_inq NPROC=2`` (on the other commits) gave these figures. Area holds the
macros, and slack is the layout estimate at the slow corner in ns.

===========  ========  =========  ========  =======  ===========================================================

Commit       Cells     Registers  Area mm2  Slack    Latest path
===========  ========  =========  ========  =======  ==================================================================
``b7e89b7``    65,945      9,293     2.268    -1.03  ``cfg.port_rst[0]`` to ``beat.valid``, port to port
``1513b72``    65,042      9,306     2.262    +0.04  ``u_cam.valid_q[1]`` to ``pkt.hdr_busy``
``2200b7d``    66,870      9,428     2.287   +0.005  cell-link macro through the link decoder to ``u_cbuf.u_tag.rd_data``
===========  ========  =========  ========  =======  ==================================================================

``1513b72`` holds the first three changes and ``2200b7d`` all seven. Both meet the clock
in synthesis. The latest path of ``2200b7d`` is the one that led the cell buffer alone
(Cell buffer, Registered read outputs and ownership checks).

The first layout, ``make pnr-pc_inq NPROC=2`` on ``1513b72``, routed every net with no
router DRC violation and held hold at both corners, but setup missed at the slow corner by
0.456 ns (total -48.5 ns) and met at the fast one (+1.286 ns). Every failing endpoint was a
registered output of the unit: ``bufstat.xoff_prefix`` (-0.46 ns, from the gap counts of
the link XOFFs), ``req.head_eligible`` (-0.32 ns, from the bad-head records), the beat
outputs (-0.28 ns, from the head pointer of the grant FIFO) and ``pkt.hdr_accept`` and
``pkt.hdr_busy`` (-0.22 ns, from the CAM valid flags). The clock tree of the 5.8 mm2 block
reaches its flops about 1.55 ns after the clock port at the slow corner, while the output
budget counts from an ideal edge. So a registered output may have little more than 1.2 ns
of logic behind its flop, where synthesis had allowed for a tree of 0.67 ns. The last four
changes above answer these paths.

The second layout, on ``2200b7d``, missed at the slow corner by 0.036 ns on one endpoint,
the cell-link macro through the link decoder into the chain check's tag read register
(``u_cbuf.u_tag.rd_data[3]``). Every output of the unit met, the closest being
``pkt.hdr_accept`` at +0.03 ns. That path lies in the cell buffer, which we left alone,
so the input queues are now repaired to a setup margin of 0.1 ns (``syn/config.mk``).

The third layout, ``make pnr-pc_inq NPROC=2`` on ``8734f9e`` (the RTL of ``2200b7d`` with
that margin), passes. It has 89,319 cells and 13 macros on 5.887 mm2 at 45% utilization,
every net routed and no router DRC violation. Setup is +0.032 ns at the slow corner and
+1.473 ns at the fast one, hold +0.615 ns and +0.128 ns, and the routed netlist was proved
equal to the synthesized one and that to the RTL. Its row is in Layout results.

These runs cover the changes:

- ``make -j2 lint`` is clean on ``2200b7d``.
- ``unit-inq``, ``unit-inq-s2`` and ``unit-inq-s4`` pass on ``1513b72`` and on ``2200b7d``
  with 1,714,676, 1,706,282 and 1,735,990 checks on both. ``unit-csr`` and
  ``unit-csr-s2`` (149,261 checks each), ``unit-xbar`` (6 tests), ``unit-outq``,
  ``unit-outq-s2`` and ``unit-outq-release-xoff`` pass on ``1513b72``, and none of their
  units changed after it.
- ``fabric-port-reset``, ``fabric-port-reset-markers``, ``fabric-fence``,
  ``fabric-cam-parity``, ``fabric-pointer-error`` and ``fabric-idle-single`` pass on
  ``1513b72`` and on ``2200b7d``, with the header out 18 cycles after the header in at
  worst (limit 24). ``fabric-saq-threshold``, ``fabric-xoff-cam-full``,
  ``fabric-hol-timeout``, ``fabric-uniform-single``, ``fabric-nested-prefix`` and
  ``fabric-hotspot`` pass on ``2200b7d``.
- ``dv/mutants/run.py --check`` finds every row on its line. ``dv/mutants/run.py --rows
  M38,M14`` kills both, M38 on its line that now sets the next state of an owed XON and
  M14 on the flush of the unit. The other input-queue rows were not run.
- ``make synth-pc_csr NPROC=2`` on ``8734f9e`` (the RTL of ``2200b7d``) meets the clock
  with +0.04 ns, 19,557 cells and 3,401 registers. Its latest path is still
  ``write_addr_q`` to ``ras.cap_clear``, and the new ``cfg.port_rst_next`` outputs follow
  at +0.055 ns. Its layout was not run again.
- ``make synth-pc_outq NPROC=2`` on ``79504dd`` (the RTL of ``2200b7d``, whose CAM repairs
  from a register) meets the clock with +0.20 ns, 76,769 cells and 11,658 registers (+0.01 ns
  on ``f5bd570``). Its latest path is the cell-link macro into the tag read register of its
  cell buffer. Its layout was not run.
- The whole switch was not synthesized again, so the effect of the CAM repair on its
  worst endpoints is not measured.
=======
Output marks and transmitter check field
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We shortened the two paths of that list that lie in ``pc_outq`` and ``pc_ltx``. No cycle
moves at a port, so the specification is unchanged.

- The marker unit compares the prefixes of every pair of entries in the allocation cycle
  and registers which entries are shorter matches of which, with the entry lengths. For this
  the output queue shows the prefix of the XOFF in place of every free entry. In the cycle
  after, the parent is the longest registered match that is still live, picked by comparing
  every pair of lengths at once, so the parity check of the CAM copies only gates the pick.
  No other entry is written between the two cycles, so the parent is the one the search of
  the whole CAM found before, and the lower entry still wins on equal lengths. The input
  queues take their parent from their own lookup, and their markers do not change.
- The transmitter forms its START and CHARGE words whole, beside the other words, and the
  START or CHARGE decision only selects at ``tx_data_o``. Each is exclusive with every other
  word. The check field is linear in the word, so it is built as parity trees over fixed bit
  sets instead of the unrolled bit-serial CRC-16, and the shares of ``next_seq`` and
  ``rp_seq`` are registered from the next values of the two sequences.
- The transmitter compares the received sequence with ``acked_seq`` and ``next_seq`` a cycle
  ahead, on the next values of the three sequences, so the replay decision in front of the
  START starts at flops instead of behind two subtractions. The unit checker compares these
  flags with the compares of the sequences in every cycle.

``make synth-pc_outq NPROC=2`` and ``make synth-pc_ltx NPROC=2``, before on commit
``b7e89b7`` and after on the commits named, give these layout estimates.

==============  =========  ========  =========  =======  ===================================================================
Block           Commit     Cells     Registers  Slack    Latest path
==============  =========  ========  =========  =======  ===================================================================
pc_outq         b7e89b7      77,040     11,650    +0.13  ``u_cbuf.u_trailer`` SRAM read data to ``u_cbuf.u_read.slot[527]``
pc_outq         e1c817a      77,811     11,678    +0.18  ``u_cbuf.u_link`` SRAM read data to ``u_cbuf.u_tag.rd_data[1]``
pc_outq         437d9bf      77,495     11,677    +0.17  ``u_cbuf.u_link`` SRAM read data to ``u_cbuf.u_tag.rd_data[5]``
pc_ltx          b7e89b7      17,156      3,688    +0.30  ``cfg.ack_timeout[2]`` to ``tx_data_o[58]``
pc_ltx          38c56dc      17,379      3,718    +0.07  ``link.link_up`` to ``u_crc_table.memory[7][7]``
==============  =========  ========  =========  =======  ===================================================================

Both units meet the clock alone, and the estimate of a unit that meets says little beyond
that. We timed the same netlists with the endpoints restricted as shown (ideal clocks, before
repair, slow corner, ports at their unit budgets). The figure is the latest arrival in ns
after the clock edge, against a required time of about 9.95 ns.

========================================================  ========  ========
Paths                                                     Before    After
========================================================  ========  ========
``u_cam.copy_q`` to ``u_iso.u_marker.mark_parent``        6.40      3.36
Any start to the registered compares (``shorter_q``)                5.37
``u_cam.copy_q`` to ``u_cam.copy_q`` (CAM repair)                   6.09
``next_seq`` to ``tx_data_o``                             6.94      2.38
Any register to ``tx_data_o``                             6.96      4.74
Any start to ``tx_data_o``                                8.33      7.49
========================================================  ========  ========

The marks are now shorter than the CAM's own repair path in the same netlist. The latest
path into ``tx_data_o`` starts at the ``cfg.ack_timeout`` port, which the unit budget puts at
30% of the period, and runs through the timer compare into the START decision. In the switch
it starts at a register of ``pc_csr``. The cell counts grew by 771 in ``pc_outq`` (pair
compares and their flops) and by 223 in ``pc_ltx`` (the START and CHARGE words and their
select). Commit ``437d9bf`` also registers the ready of the output queue (see Layout
results), which the path table does not touch.

``make synth NPROC=3`` on commit ``437d9bf`` gives 1,208,613 cells, 168,222 registers and
38.46 mm2, and misses the clock by 0.83 ns in the layout estimate (1.26 ns on ``e3a1786``).
It took about 20 minutes of wall time and 4.0 GB at most. The output marks and the
transmitter have left the twenty worst endpoints of the timing of the whole netlist, the last
of which stands at -2.09 ns. These are the ten worst.

==  ====================================================  ==========================================================  =======
#   Startpoint                                            Endpoint                                                    Slack
==  ====================================================  ==========================================================  =======
1   ``g_port[1].u_inq.u_cam.copy_q[33]``                  ``g_port[1].u_inq.u_iso.req_shorter[3]``                    -2.35
2   ``g_port[5].u_inq.u_cbuf.u_queue.q_pkts[2]``          ``g_port[5].u_inq.u_cbuf.u_queue.u_scrub.entry[2]``         -2.24
3   ``g_port[5].u_inq.u_cbuf.u_queue.q_pkts[2]``          ``g_port[5].u_inq.u_cbuf.u_queue.u_scrub.entry[5]``         -2.23
4   ``g_port[5].u_inq.u_cbuf.u_queue.q_pkts[2]``          ``g_port[5].u_inq.u_cbuf.u_queue.u_scrub.entry[6]``         -2.23
5   ``g_port[6].u_inq.u_cbuf.u_queue.q_pkts[2]``          ``g_port[6].u_inq.u_cbuf.u_queue.u_scrub.entry[2]``         -2.22
6   ``g_port[6].u_inq.u_cbuf.u_queue.q_pkts[2]``          ``g_port[6].u_inq.u_cbuf.u_queue.u_scrub.entry[5]``         -2.21
7   ``g_port[6].u_inq.u_cbuf.u_queue.q_pkts[2]``          ``g_port[6].u_inq.u_cbuf.u_queue.u_scrub.entry[6]``         -2.21
8   ``g_port[5].u_inq.u_cbuf.u_queue.q_pkts[2]``          ``g_port[5].u_inq.u_cbuf.u_queue.u_scrub.entry[7]``         -2.20
9   ``g_port[1].u_inq.u_cam.copy_q[33]``                  ``g_port[1].u_inq.u_iso.req_shorter[1]``                    -2.16
10  ``g_port[6].u_outq.u_iso.ovf_copy_q[213]``            ``g_port[6].u_outq.u_cam.copy_q[226]``                      -2.12
==  ====================================================  ==========================================================  =======

Synthesis names the first as the latest path. The input queues lead now, with the CAM
compares of an allocation request and the queue scrub of their cell buffer. The next path of
the output queues is the one of the overflow table noted earlier, where the exact match of
an XOFF over the parity-checked overflow copies decides whether a CAM entry is written.

These runs cover the change, all on the RTL of ``437d9bf`` unless named:

- ``make -j2 lint`` passes on ``fb5aaf6``. On ``437d9bf`` it failed, because ``purging`` of
  ``pc_outq`` is now read only by the bound checker, and ``fb5aaf6`` waives that warning.
- ``unit-outq``, ``unit-outq-s2`` and ``unit-outq-release-xoff`` pass (79,745 and 79,175
  checks on seeds 1 and 2). The checker compares the registered ready with its terms in
  every cycle (``a_ready_terms``).
- ``unit-link``, ``unit-link-s2``, ``unit-link-s4`` and ``unit-link-flagflip`` pass on
  ``38c56dc`` (340,774 checks on seed 1), with the checker comparing the sequence flags with
  the sequences (``a_seq_flags``). The testbench checks the CRC-16 of every control word
  that a transmitter sends with its own CRC function.
- ``unit-inq``, ``unit-inq-s2`` and ``unit-inq-s4`` pass on ``38c56dc`` (1,729,369 checks on
  seed 1), whose marker unit is that of ``437d9bf``.
- The mutant rows M69, M70 and M138 of the transmitter, whose lines moved, are killed by
  ``unit-link`` on ``d05db9f``. The other rows whose lines moved were not run again.
- ``fabric-hotspot`` (throughput to the other destinations 98.6%, every isolation queue free
  34 cycles after the last hot-spot delivery, 23,072 packets and no reference-model
  mismatch), ``fabric-idle-single`` (worst 18 cycles), ``fabric-linkerr-single``,
  ``fabric-port-reset``, ``fabric-port-reset-markers``, ``fabric-cam-parity`` and
  ``fabric-nested-prefix`` pass. ``fabric-release-race`` fails as listed, on its input XOFF
  case alone (44 rounds).
- On ``d05db9f``, before the registered ready, the same scenarios but ``fabric-port-reset``
  passed as well, with ``fabric-xoff-cam-full``, and ``fabric-release-race`` failed the same
  way.

Whole switch with both changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth NPROC=7`` on commit ``9c9670e``, which holds the input queue changes and the
output marks and check field together, gave 1,218,747 cells with 169,386 registers and
232 macros on 38.63 mm2 in 3.6 minutes and 4.6 GB. It misses the clock by 0.83 ns in the
layout estimate, as on ``437d9bf``. The latest path and the twenty worst endpoints of the
timing of the whole (-2.27 ns to -2.13 ns) now all lie in the overflow table of output
queue 1, from one copy of an entry (``u_iso.ovf_copy_q``) through its parity check to the
write of the other copy, which is the table's own repair. The input CAM compares and the
input queue scrub that led on ``437d9bf`` are no longer among them. The overflow table
would need the same treatment as the CAM, a repair written a cycle after its check from a
registered choice. That change was not made.

Overflow table decided a cycle ahead
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The overflow table of ``pc_outq_iso`` now repairs like the CAM. A failing copy is chosen and
reported in one cycle and rewritten in the next from registered flags and a registered copy
of the good one (``ovf_source_q``). An XOFF or XON is compared with every CAM entry and with
both copies of every overflow entry in the cycle in which it is on the unit's ports, a cycle
ahead of its decision, and the matches are registered. Each overflow copy is compared with
the word's prefix together with the parity of that prefix, so a copy that matches has good
parity and no parity tree lies in front of the match. In the decision cycle one correction
is applied: the entry that the word before may have written at the end of that cycle (a CAM
allocation or an overflow fill) takes a compare of the two words' prefixes, made a cycle
ahead as well. The free-slot search and the hit, fill and refusal now start from registers.
The cycles at the unit's ports are unchanged. A copy that fails in the decision cycle itself
is seen from the next cycle, and the specification states the outcome (Simultaneous
requests).

The CAM and the overflow table now rewrite a failing copy with the value that the source
copy had at the check, and compare the source with that value in the rewrite cycle. A
source that changed by then, by two flips that its parity cannot see among others, makes
the entry lost and reported, where before the two flips were copied into both copies.

The register block now reads the RAS counts and the output slots read the head timers
through a compare per existing entry, so the reads past the end of ``ras.event_count`` and
``hol_expired`` that synthesis warned of (SV-276) are gone.

Measured with ``make synth-pc_outq``, ``make synth-pc_inq`` and ``make synth-pc_csr`` with
``NPROC=2``, before on commit ``ae48bd7`` and after on commit ``2704cf1``, on a machine
shared with other builds. Slack is the layout estimate in ns. The overflow column gives the
worst endpoint of the overflow table in the timing of the unit's whole netlist.

==========  ============  ===========  ============  ===========  =========================
Block       Cells before  Cells after  Slack before  Slack after  Overflow, before and after
==========  ============  ===========  ============  ===========  =========================
pc_outq           76,814       79,627         +0.12        +0.15  -0.41 and -0.10
pc_inq            66,870       67,987        +0.005        +0.02
pc_csr            19,557       19,627         +0.04       +0.003
==========  ============  ===========  ============  ===========  =========================

Before, the worst overflow endpoint ran from one copy through its parity check and the
repair choice into the other copy (``u_iso.ovf_copy_q`` to ``u_iso.ovf_copy_q``). After, it
runs from a copy through the same check and choice into the registered good copy
(``u_iso.ovf_source_q``), a single register instead of every copy's write enable. The
latest path of ``pc_csr`` moved from ``ras.cap_clear`` to ``cfg.port_rst_next``, both from
the registered write address, and these figures move by about 0.1 ns from run to run.

``make synth NPROC=3`` of the whole switch with the RTL of ``2704cf1`` gave 1,246,755 cells
with 170,522 registers on 38.96 mm2 and peaked at 4.1 GB. It took 30 minutes of wall time
on a machine with a load of 35 to 40. The layout estimate misses the clock by 1.13 ns (0.83 ns
on ``9c9670e``). The overflow table is no longer among the twenty worst endpoints of the
timing of the whole. The queue scrub of an input cell buffer leads again, as on ``437d9bf``,
and these are the ten worst endpoints:

==  ============================================  ===================================================  =======
#   Startpoint                                    Endpoint                                               Slack
==  ============================================  ===================================================  =======
1   ``g_port[5].u_inq.u_cbuf.u_queue.q_pkts[2]``  ``g_port[5].u_inq.u_cbuf.u_queue.u_scrub.entry[7]``    -2.33
2   ``g_port[5].u_inq.u_cbuf.u_queue.q_pkts[2]``  ``g_port[5].u_inq.u_cbuf.u_queue.u_scrub.entry[6]``    -2.29
3   ``g_port[5].u_inq.u_cbuf.u_queue.q_pkts[2]``  ``g_port[5].u_inq.u_cbuf.u_queue.u_scrub.entry[4]``    -2.24
4   ``g_port[5].u_inq.u_cbuf.u_queue.q_pkts[2]``  ``g_port[5].u_inq.u_cbuf.u_queue.u_scrub.entry[2]``    -2.22
5   ``g_port[6].u_ltx.u_skid.read_ptr``           ``g_port[6].u_ltx.held_cells[15]``                     -2.21
6   ``g_port[5].u_inq.u_cbuf.u_queue.q_pkts[2]``  ``g_port[5].u_inq.u_cbuf.u_queue.u_scrub.entry[5]``    -2.20
7   ``g_port[5].u_inq.u_cbuf.u_queue.q_pkts[2]``  ``g_port[5].u_inq.u_cbuf.u_queue.u_scrub.entry[3]``    -2.16
8   ``g_port[7].u_inq.u_cbuf.u_queue.q_pkts[2]``  ``g_port[7].u_inq.u_cbuf.u_queue.u_scrub.entry[4]``    -2.11
9   ``g_port[5].u_inq.u_cbuf.u_queue.q_pkts[2]``  ``g_port[5].u_inq.u_cbuf.u_queue.u_scrub.entry[1]``    -2.09
10  ``g_port[6].u_ltx.u_skid.read_ptr``           ``g_port[6].u_ltx.held_cells[14]``                     -2.07
==  ============================================  ===================================================  =======

Further down the twenty come the flush count of an output queue (-2.04 ns), the CAM compares
of an input queue into its shorter-prefix request (-2.04 ns) and, new, the registered source
copy of the input CAM repair (``g_port[0].u_inq.u_cam.source_q``, -2.02 ns), which sits
behind the parity check and the choice of entry like the one of the overflow table.

These runs cover the change, on the RTL of ``2704cf1`` and the CAM checker of ``4cd756c``:

- ``make -j3 lint`` and ``make elab`` pass. ``make elab`` still warns of two reads past the
  end of an array outside these units (``drop_left`` in ``pc_inq``, ``head_record`` in
  ``pc_outq_purge``).
- ``unit-outq`` and ``unit-outq-s2`` pass (79,277 and 79,847 checks) with the new cases at
  the end of the run, and so do ``unit-outq-release-xoff`` and
  ``unit-outq-notify-together``. ``unit-inq``, ``unit-inq-s2`` and ``unit-inq-s4`` pass
  (1,675,380, 1,712,769 and 1,745,983 checks), and ``unit-csr`` and ``unit-csr-s2`` pass
  (150,253 checks each).
- ``fabric-xoff-cam-full``, ``fabric-cam-parity``, ``fabric-release-race``,
  ``fabric-idle-single`` (18 cycles at worst) and ``fabric-nested-prefix`` pass. The other
  scenarios were not run.
- The CAM proof of ``make formal`` (``cam.sby``) passes.
- Two faults planted in copies of the tree were caught: without the bypass of the entry
  written by the word before, the back-to-back case of ``unit-outq`` fails, and without the
  compare of the source copy, the repair case of ``unit-inq`` fails together with the CAM
  checker's ``a_well_formed``.
- ``dv/mutants/run.py --rows M63,M64,M67,M126,M127,M128,M129,M130 --jobs 2 --opt O0``
  killed seven rows and M130 survived (see the README's known issues).

Before
~~~~~~

Measured on commit ``117666b`` with ``make synth NPROC=2`` and ``make synth-BLOCK NPROC=2``.

==================  ==========  =========  =======  ==========================
Block               Cells       Flops      Slack    Make target
==================  ==========  =========  =======  ==========================
pc_lrx                   1,860        366    +0.09  ``make synth-pc_lrx``
pc_ltx                  15,274      3,300    +0.22  ``make synth-pc_ltx``
pc_fc                    2,252        353    +0.06  ``make synth-pc_fc``
pc_inq                  81,922     14,393    +0.07  ``make synth-pc_inq``
pc_outq                 52,353      7,968    +0.20  ``make synth-pc_outq``
pc_cbuf_in              66,620     13,128    +0.14  ``make synth-pc_cbuf_in``
pc_cbuf_out             34,908      6,417    +0.08  ``make synth-pc_cbuf_out``
pc_alloc                50,724      1,872    +0.11  ``make synth-pc_alloc``
pc_xbar                 14,423      1,664   +0.004  ``make synth-pc_xbar``
pc_notify                  378         42    +0.03  ``make synth-pc_notify``
pc_ras                   5,579      1,601    +0.69  ``make synth-pc_ras``
pc_csr                  15,889      2,493    +0.04  ``make synth-pc_csr``
pc_switch            1,323,573    218,563    -2.82  ``make synth``
==================  ==========  =========  =======  ==========================

The units meet the clock alone, but ``pc_alloc`` does so on a path from its head inputs
straight to its grant outputs, which its layout missed by 0.92 ns. The switch misses by
2.82 ns. These are its ten worst endpoints as ``make synth`` lists them (timing of the whole
netlist with longer wires and less repair, so the figures differ a little from the estimate).

==  ==================================================  ================================================  =======
#   Startpoint                                          Endpoint                                          Slack
==  ==================================================  ================================================  =======
1   ``g_port[2].u_inq.granted_cells[10]``               ``g_port[2].u_inq.avail_cells[7]``                -2.83
2   ``g_port[2].u_inq.granted_cells[10]``               ``g_port[2].u_inq.avail_cells[4]``                -2.81
3   ``g_port[2].u_inq.granted_cells[10]``               ``g_port[2].u_inq.avail_cells[0]``                -2.79
4   ``g_port[2].u_inq.granted_cells[10]``               ``g_port[2].u_inq.avail_cells[1]``                -2.79
5   ``g_port[2].u_inq.granted_cells[10]``               ``g_port[2].u_inq.avail_cells[2]``                -2.79
6   ``g_port[2].u_inq.granted_cells[10]``               ``g_port[2].u_inq.avail_cells[3]``                -2.79
7   ``g_port[6].u_inq.granted_cells[12]``               ``g_port[6].u_inq.avail_cells[6]``                -2.77
8   ``g_port[2].u_inq.granted_cells[10]``               ``g_port[2].u_inq.avail_cells[8]``                -2.77
9   ``g_port[3].u_outq.u_cam.copy_q[40]``               ``g_port[3].u_outq.u_iso.mark_parent[0][0]``      -2.77
10  ``g_port[3].u_outq.u_cam.copy_q[40]``               ``g_port[3].u_outq.u_iso.mark_parent[0][1]``      -2.77
==  ==================================================  ================================================  =======

The worst path through the allocator comes 20th, at -2.71 ns, from the output CAM of
``pc_outq`` (``g_port[3].u_outq.u_cam.copy_q[40]``) through the allocator's lookup into
``u_alloc.g_input[5].u_input.grant_held``. Synthesis reports that the clock is out of reach
for the whole switch (FLOW-042), so it gives up on the paths that follow the worst one and
they can look worse than they are.

Allocator, crossbar and notification bus
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The allocator keeps its three stages (pick, request with lookup and admission, grant), so a
head shown in one cycle is granted two cycles later and one queue still gets a grant every
second cycle. The changes take every input of the unit off the paths to its outputs, except
the port state that the grant must see as it stands.

- The grant no longer compares the held request with the queue heads. An input keeps a busy
  head in place (``head_busy``), so the held grant goes out from flops and is gated only by
  the fence, reset, ready and CAM change of its two ports.
- Each output copies its CAM entries, prefix masks and match order into flops. Since the
  copy is a cycle late, a lookup is cancelled by a change pulse or a blocked cycle in the
  cycle before it, in its own cycle or in its grant cycle.
- The pick and request stages read the port state of the previous cycle from flops.
- The admission check compares the payload length with the room of the queue in words, so
  no adder sits between the request and the input arbiter.
- An input learns of its grant from the output registers in the grant cycle, which takes an
  eight-input OR off the request path.
- ``pc_rr_arb`` keeps its priority as a mask in flops instead of an index and a compare.
- ``pc_xbar`` forms its input ready per output from the slot registers, so an input's port
  only selects it.

After
~~~~~

Measured on commit ``eeb4f14`` with the changes above, with the same make targets. The
layout figures of ``pc_alloc``, ``pc_xbar`` and ``pc_notify`` below are from
``make pnr-BLOCK NPROC=4`` on these changes.

==================  ==============  =============  ==============  ==========================
Block               Slack before    Slack after    Layout after    Make target
==================  ==============  =============  ==============  ==========================
pc_alloc                    +0.11          +0.12           0.480   ``make synth-pc_alloc``
pc_xbar                    +0.004          +0.48           2.151   ``make synth-pc_xbar``
pc_notify                   +0.03          +0.30           1.125   ``make synth-pc_notify``
pc_switch                   -2.82          -4.26                   ``make synth``
==================  ==============  =============  ==============  ==========================

Synthesis trades area for slack until a unit just meets the clock, so the figures of a unit
that meets say little beyond that. The layout of ``pc_alloc`` now meets with 0.48 ns to
spare. The switch misses by 4.26 ns, and these are its ten worst endpoints:

==  ==================================================  ================================================  =======
#   Startpoint                                          Endpoint                                          Slack
==  ==================================================  ================================================  =======
1   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[6].u_count.count[223]``            -4.26
2   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[6].u_count.count[222]``            -4.02
3   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[0].u_count.count[255]``            -4.02
4   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[6].u_count.count[191]``            -3.94
5   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[0].u_count.count[159]``            -3.93
6   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[6].u_count.count[95]``             -3.91
7   ``g_port[5].u_inq.u_cbuf.u_queue.q_cells[81]``      ``g_port[5].u_inq.avail_cells[7]``                -3.82
8   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[2].u_count.count[255]``            -3.81
9   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[0].u_count.count[95]``             -3.80
10  ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[0].u_count.count[254]``            -3.78
==  ==================================================  ================================================  =======

The worst path now runs through the port counters of ``pc_csr``, which owns it, and the
next unit in the list is ``pc_inq`` (its available-cell count). No path of the allocator,
the crossbar or the notification bus is among the twenty worst endpoints. Timing the same
netlist with the endpoints or startpoints restricted to these units still shows misses, which
synthesis did not repair because the switch as a whole is out of reach:

=====================================================  =========================================  =======
Startpoint                                             Endpoint                                   Slack
=====================================================  =========================================  =======
``u_xbar.read_slot[15]``                               ``g_port[3].u_inq.granted_cells[35]``      -1.39
``u_alloc.g_output[2].u_output.grant_src_onehot[2]``   ``u_alloc.g_output[2].u_output``           -1.12
                                                       ``.last_winner[1]``
``u_notify.bcast_prefix[33]``                          ``g_port[0].u_inq.u_iso.blocked[2]``       -0.84
``g_port[5].u_inq.u_cbuf.u_read.u_fifo.read_ptr[0]``   ``u_xbar.out_data[271]``                   -0.61
=====================================================  =========================================  =======

The allocator path runs from the held grant through its cells and the headroom of its queue
into the input arbiter. The crossbar path runs from the slot registers through the input
ready into the granted-cell count of ``pc_inq``. The other two end or start in ``pc_inq``.

Whole switch on the final cell buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on commit ``46a7305``, with the cell buffers on RAMs, the two-cycle input
lookup and the allocator changes above, gives 922,668 cells, 121,744 registers and
34.05 mm\ :sup:`2` including the macros. The layout estimate misses the clock by 1.79 ns
(3.54 ns before this round). The timing of the whole, with longer wires and less repair than
the estimate, gives these ten worst endpoints:

==  ==================================================  ================================================  =======
#   Startpoint                                          Endpoint                                          Slack
==  ==================================================  ================================================  =======
1   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[5].u_count.count[159]``            -3.39
2   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[4].u_count.count[223]``            -3.23
3   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[6].u_count.count[223]``            -3.17
4   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[5].u_count.count[158]``            -3.15
5   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[6].u_count.count[191]``            -3.09
6   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[5].u_count.count[255]``            -3.03
7   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[4].u_count.count[222]``            -3.01
8   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[2].u_count.count[190]``            -3.01
9   ``u_csr.count_mask_q[0]``                           ``u_csr.g_port[3].u_count.count[255]``            -2.97
10  ``g_port[0].u_inq.granted_cells[28]``               ``g_port[0].u_inq.avail_cells[7]``                -2.97
==  ==================================================  ================================================  =======

The per-port copies of the counter write mask in ``pc_csr`` are merged by synthesis into
one flop, which then drives every port's counters through their adders. The next path is
the available-cell count of ``pc_inq``. ``pc_csr`` meets the clock alone with 0.03 ns to
spare.

Available-cell count of the input queues
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register that flow control reads (``avail_cells`` of ``pc_inq``) was formed from the
queue cell counts of the buffer and the granted-cell counts of the SAQs through about ten
adders and compares in a row. We now keep the counts it needs in registers of their own and
form both possible results ahead of the late decisions. No decision changes: the unit
testbench passes the same number of checks on both seeds as before the change, and the unit
checker compares the new counts with the old ones in every cycle.

- Each SAQ keeps its queued and granted cells in one count, changed only by commits and
  frees, and its reserve (40 cells less that count) in a second register, which the bound
  check of the lookup reads as well.
- The cells not held by a committed packet are counted directly instead of being
  subtracted from 256.
- The results with and without the reserve of a SAQ allocated in the cycle are both formed,
  and the allocation decision only selects one. A flush, a rebuild of the buffer and a
  fenced input side clear the register instead of zeroing one of its terms.
- The lookup picks the longest match by comparing every pair of entries at once and checks
  the bound of every entry before the winner is known, which shortens the commit into the
  buffer's free count.
- The cells of each SAQ head are formed before the grant arrives, so the grant only selects
  them for the granted-cell count.

Measured with ``make synth-pc_inq NPROC=2``, before on commit ``81832ea`` and after with the
change, by timing the synthesized netlist with the endpoints restricted as shown (ideal
clocks, before repair, slow corner, in ns). Ports have an input delay of a third of the
period.

==================================================  ========  ========
Paths                                               Before    After
==================================================  ========  ========
``granted_cells`` to ``avail_cells``                -6.71     no path
Buffer queue cell counts to ``avail_cells``         -6.79     no path
Worst register path into ``avail_cells``            -6.79     +0.82
Worst port path into ``avail_cells``                          -2.53
Worst path into the buffer's free count             -3.13     +0.19
Worst path into the buffer's free-list pointer      -3.72     -0.46
Grant inputs to ``granted_cells``                   -3.56     -1.77
==================================================  ========  ========

The worst register path into ``avail_cells`` now starts at the CAM and runs through the
allocation decision of the isolation logic, which selects the result. The worst port path
starts at the header from the receiver and runs through the adder of the header cells. An
earlier run with the same available-cell logic, which differed only in the lookup and the
granted-cell count, gave -0.34 ns on that path, so its figure moves with the order in which
synthesis builds that adder. Before the change the register paths were worse and the port
paths were not reported. The unit still misses the clock (by 4.40 ns in the layout
estimate, 4.91 ns before) on paths of the cell buffer and of the isolation logic.

Input allocation in two stages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The isolation allocation of ``pc_inq`` ran in one cycle from the CAM copies through their
parity checks, the exact-prefix and parent searches and the allocation decision into the
marker tag, the CAM write and the available-cell count. It now takes two cycles (see the
specification, Allocation).

- The first stage picks the request and compares it with every entry. The second works from
  registers. It fixes up the one entry written in the cycle before, picks the parent by
  comparing every pair of lengths at once, and uses the lost flags of the first stage.
- The reserve is compared with three registered bounds (the promised cells and the window
  of the two figures flow control was shown), so the promised cells from ``pc_fc`` reach
  only a register.
- The marker unit makes the idle test of every queue before the parent is known, and the
  parent only selects.
- The grant selects between granted-cell counts formed ahead.

Measured with the synthesis script of ``make synth-pc_inq`` and three threads, with the
endpoints restricted as shown (ideal clocks, before repair, slow corner, in ns, ports at a
third of the period). Before is the tree without the change, after is the tree with it.

======================================================  ========  ========
Paths                                                   Before    After
======================================================  ========  ========
Worst path into the isolation logic                     -7.27     -3.22
Worst path into ``avail_cells``                         -0.39     -0.24
Grant inputs to ``granted_cells``                       -3.12     -0.19
Worst path of the cell buffer                           -7.11     -8.24
Layout estimate of the unit, clock missed by            6.07      6.87
Cells                                                   52,501    53,375
Registers                                               6,803     6,941
======================================================  ========  ========

The worst path into ``avail_cells`` starts at the header from the receiver, as before. The
worst path into the isolation logic after the change starts at the CAM copies and runs
through the lost flag, the busy refusal of the lookup and the enqueue into the marker's idle
test. We tried forming the idle tests and counts with and without that enqueue, and the
shown figure from a third precomputed difference. One run of the script gave -6.24 ns into
the marker (from the registered prefix of the last write, through the parent choice) and
-1.43 ns into ``avail_cells``, so both changes were dropped. Runs of different trees also
differ on paths that no change touched (the cell buffer moved from -7.11 to -8.24 ns), so a
single run is a rough figure. The unit still misses the clock, first
on paths of the cell buffer (its error register from the owned-cell flags, and its scrub
registers from the link RAM), then on paths from the port reset and fence inputs
(``cfg.port_rst`` into ``granted_cells`` and the marker counts at -3.5 ns, ``cfg.port_fence``
into the bad-trailer records at -5.7 ns).

Register block, flow control, allocator and crossbar
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once the counters no longer led, the whole netlist showed paths of the same four units
through adders that sit behind a late signal. We moved every such adder in front of the late
signal, so that the late signal only selects among results formed from registers. What is
seen at the ports and in the registers does not change.

- ``pc_csr`` registers the counter write strobes per counter and byte, and the write data
  per port. Each copy loads under its own decode, so synthesis can no longer merge them into
  one flop that drives every counter.
- Each traffic counter keeps an all-ones flag per nibble in a register. The increment goes
  through an adder on the low nibble only (the low three for the byte counters), and the
  carry into every nibble above is an AND of flags. The checker compares the flags with the
  counter in every cycle.
- Every APB write of ``pc_csr`` is decoded in the setup cycle and applied from registers on
  the edge that ends the access. A configuration register merges the strobed bytes with its
  own value instead of the read value, and the read select takes the port of each page from
  its own address field.
- ``pc_fc`` forms the next transmit room for each limit and charge that can occur, and the
  START charge and the link state from the transmitter only select one. The advertised limit
  forms the window sum and the available-cell sum with their compares at once.
- Each output of ``pc_alloc`` keeps the headroom of its queues in a register that already
  holds the grant being held. The next headroom is formed for every input's request at
  once, and the arbiter's winner selects it. Each input keeps a register of its own held
  grant instead of an OR of the outputs. The formal harness checks both against its shadow
  counts.
- ``pc_xbar`` keeps the ready of every input towards every output in a register formed from
  the next slot state. The same one-hot register selects the beat that moves.

The unit testbenches of the register block, flow control, allocator and crossbar pass on
their seeds, and on seed 1 in four-state simulation. The proof of the allocator is complete
and the bounded proof of the crossbar holds to depth 8. The register block testbench gained
directed cases for a carry through every nibble of a packet and a byte counter, and for a
strobed write that meets a carry.

Measured with ``make synth-BLOCK NPROC=2``, before on commit ``81832ea`` and after with these
changes. Area is in mm\ :sup:`2` and slack in ns. ``pc_ras`` and ``pc_notify`` are unchanged.

==========  =============  ============  ===========  ==========  ============  ===========
Block       Cells before   Cells after   Area before  Area after  Slack before  Slack after
==========  =============  ============  ===========  ==========  ============  ===========
pc_csr             16,469        19,460        0.254       0.311         +0.03        +0.06
pc_fc               2,548         2,645        0.041       0.042         +0.05        +0.07
pc_alloc           45,602        55,679        0.569       0.663         +0.12        +0.11
pc_xbar            13,740        15,141        0.207       0.216         +0.48        +0.40
==========  =============  ============  ===========  ==========  ============  ===========

The allocator grew by a tenth of a square millimetre, for the request of each input taken
off each queue's headroom in parallel. ``make synth`` took between 7 and 17 minutes of wall
time for each run below, with two threads on a shared machine.

Each row below is one ``make synth NPROC=2`` on commit ``81832ea`` with the changes
listed so far. The estimate is the layout estimate that fails ``make synth``. The endpoint
figure is the worst of the timing of the whole netlist, which has longer wires and less
repair. Once the clock is out of reach, synthesis aims at what is in reach, so the estimate
of nearly the same netlist moves by about 0.3 ns from run to run.

================================  ========  =========  ========  ========  ========
Tree                              Cells     Registers  Area mm2  Estimate  Endpoint
================================  ========  =========  ========  ========  ========
``81832ea``                        922,190    121,744     34.06     -1.64     -3.08
Counters                           924,222    122,508     34.11     -1.96     -3.12
Writes and transmit room           925,020    122,546     34.13     -1.70     -3.44
Headroom and crossbar ready        935,388    122,618     34.24     -1.48     -3.42
Read select                        935,910    122,618     34.25     -1.73     -3.36
Advertised limit and beat select   938,173    122,618     34.25     -1.42     -3.47
================================  ========  =========  ========  ========  ========

The counters of ``pc_csr`` led at -3.08 ns and have left the list. On the last tree the
eleven worst endpoints are the CAM marks of one output queue, and the twelfth is the
available-cell count of an input. These are the worst paths that start or end in each unit,
from the timing of the whole (slack in ns).

======================================================  ==============================================  =======
Startpoint                                              Endpoint                                        Slack
======================================================  ==============================================  =======
``g_port[6].u_outq.u_cam.copy_q[36]``                   ``g_port[6].u_outq.u_iso.mark_parent[1][0]``    -3.47
``g_port[0].u_inq.u_cbuf.u_queue.q_cells[99]``          ``g_port[0].u_inq.avail_cells[7]``              -2.94
``phy_link_up_i[5]``                                    ``g_port[5].u_outq.u_free.flush[44]``           -2.43
``g_port[7].u_ltx.u_rbuf.u_queue.read_ptr[0]``          ``g_port[7].u_fc.tx_charge[15]``                -2.40
``g_port[2].u_lrx.ctl.cw_body[0]``                      ``g_port[2].u_fc.tx_room[8]``                   -2.38
``g_port[1].u_inq.u_cbuf.u_queue.head_slot[3]``         ``u_alloc.g_output[0].u_output.headroom[34]``   -1.33
``u_alloc.g_output[7].u_output.grant_src_onehot[4]``    ``g_port[7].u_outq.u_free.flush[8]``            -1.12
``u_csr.ack_timeout[1]``                                ``g_port[4].u_ltx.tx_data_o[62]``               -0.55
``g_port[5].u_inq.u_cbuf.u_read.u_fifo.read_ptr[0]``    ``u_xbar.out_data[586]``                        -0.49
``u_notify.bcast_prefix[31]``                           ``g_port[6].u_inq.u_iso.blocked[1]``            +0.17
``paddr_i[3]``                                          ``u_csr.read_data_q[12]``                       +0.56
``u_ras.event_q[849]``                                  ``u_ras.ras.event_count[340]``                  +0.65
======================================================  ==============================================  =======

The paths that start in ``pc_inq`` and its buffer reach the allocator at about 3.5 ns,
through the head select of the queue unit. Flow control still misses on the charge of a
START, which the transmitter forms late from its replay buffer, and on its own credit word
compare. Both meet the clock when the unit is synthesized alone, where synthesis still
works on them. In the whole netlist it leaves paths at some distance from the worst one
unrepaired while the clock is out of reach.

On commit ``fc8af72``, which adds the input and output queue changes, the data scrub of the
cell buffers and the split of ``pc_outq``, ``make synth`` gives 1,055,272 cells with 134,058
registers and 35.82 mm2, and misses the clock by 1.12 ns in the layout estimate (6 minutes of
wall time). The worst endpoints of the timing of the whole netlist are now the transmit room
of ``pc_fc`` from a received credit word (-2.98 ns) and the CAM marks of an output queue
(-2.97 ns). The path that synthesis names as the latest runs from ``phy_link_up_i`` into the
flush count of ``pc_outq_free``.

Open issues
-----------

The switch does not yet meet 96 MHz, so ``make synth`` and ``make pnr`` fail. We keep the
clock and fix the paths in the RTL.

- Path-by-path fixes took the miss of ``make synth`` from 7.84 ns to 1.12 ns. Registered
  unit boundaries then gave 1.67 ns, and the second round on them 1.26 ns (Timing closure).
- Three paths inside units that meet the clock alone held the switch on ``e3a1786``: the
  CAM of an output queue into its parent marks, the CAM repair of an input queue, and the
  transmitter's sequence number into its CRC-16. The input CAM repair is now written from a
  register (Input queues at 96 MHz). The output marks and the transmitter's check field have
  left the worst paths of the switch, which misses by 0.83 ns on ``437d9bf`` (Timing
  closure, Output marks and transmitter check field). The input queues' CAM compares and
  queue scrub lead now, then the overflow table of the output queues.
- A unit laid out alone reaches its flops through a clock tree of about 1.55 ns at the slow
  corner (``pc_inq``), and its registered outputs are timed from an ideal edge, so they
  must come from flops with little logic behind them.
- The whole switch has not been laid out to the end, and the layouts of ``pc_outq``,
  ``pc_cbuf_out``, the crossbar and the register block predate their last RTL changes.
- The testbenches of the cell buffer and the queue units and the top-level harness cannot
  drive a netlist (Gate-level simulation).

Cell buffer
-----------

``pc_cbuf`` no longer pops a packet's cells in one cycle. The commit reserves the packet's
cells by count and takes only its first cell, and the writer takes each further cell with
the first row of the cell before it and links it there. The free list is a FIFO of cell
indices on a two-port RAM with a two-entry prefetch. The cell links, the packet links and
the free list each fill one ``RM_IHPSG13_2P_256x16`` macro (13 of 16 bits at the input, 12
at the output), and the trailer gained the count of cells taken, which widens its RAM to two
256x32 macros.

We tried the output buffer's links and free list on flops as well (``LINK_MACRO=0``). The
macros are smaller, so both buffers use them.

Measured with ``make synth-pc_cbuf_in synth-pc_cbuf_out NPROC=2``, before on commit
``117666b`` and after with the new buffer on that commit. Area holds the macros.

========================  ========  =======  ========  =======
Block                     Cells     Flops    Area mm2  Slack
========================  ========  =======  ========  =======
pc_cbuf_in, before          66,620   13,128     2.198    +0.14
pc_cbuf_in, after           26,144    3,753     1.683    +0.12
pc_cbuf_out, before         34,908    6,417     1.401    +0.08
pc_cbuf_out, after          15,736    2,150     1.275    +0.07
pc_cbuf_out, flop links     37,168    6,794     1.473    +0.00
========================  ========  =======  ========  =======

The last row is the output buffer with ``LINK_MACRO=0``, synthesized only for this
comparison. Both buffers meet the clock with no timing exception. The worst path of the
input buffer runs from the cell-link macro output through the SECDED decoder into the error
register, and that of the output buffer from the reader's output FIFO to ``rd_bad``. The
whole switch was not synthesized again for this section.

The data-row scrub adds a written bit per data row (512 flops at the input, 256 at the
output), a 144-bit row register and a decoder and encoder for each word. In the same round
the scrub events left the severity chain and now wait for a cycle with no other event, which
shortened the path from the cell-link macro to the error register. Measured with ``make
synth-pc_cbuf_in synth-pc_cbuf_out NPROC=2``, before on commit ``81832ea`` and after with
the scrub on that commit.

========================  ========  =======  ========  =======
Block                     Cells     Flops    Area mm2  Slack
========================  ========  =======  ========  =======
pc_cbuf_in, before          26,144    3,753     1.683    +0.12
pc_cbuf_in, after           32,442    4,421     1.772    +0.25
pc_cbuf_out, before         15,736    2,150     1.275    +0.07
pc_cbuf_out, after          19,924    2,561     1.333    +0.14
========================  ========  =======  ========  =======

The worst path of both buffers now runs from the reader's output FIFO to the row and
trailer outputs.

Chain tags, residency and registered ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The chain check keeps one tag per cell, the cell that links to it, in a flop array behind the
RAM wrapper (2,048 flops at the input, 896 at the output). The tag is read in the cycle in
which the reader follows a link and compared in the next, so every free is held for one cycle.
The residency check adds an age bit per cell and a 28-bit timer. The buffer's ready outputs
no longer include the flush input, and the queue units pick the dequeued handle from a
registered handle per queue (``head_cell``) instead of a handle that the buffer selected
with their dequeue input.

Measured with ``make synth-pc_cbuf_in synth-pc_cbuf_out NPROC=3``, before on commit
``a5ca8dc`` and after with the change. Area holds the macros.

========================  ========  =======  ========  =======
Block                     Cells     Flops    Area mm2  Slack
========================  ========  =======  ========  =======
pc_cbuf_in, before          32,442    4,421     1.772    +0.25
pc_cbuf_in, after           44,083    6,788     1.966    +0.13
pc_cbuf_out, before         19,924    2,561     1.333    +0.14
pc_cbuf_out, after          25,552    3,645     1.424    +0.18
========================  ========  =======  ========  =======

Both buffers meet the clock. The worst path of the input buffer now runs from the cell-link
macro output through the SECDED decoder into the tag array's read register, and that of the
output buffer from ``wr_valid`` into the data macro's write data. A 256 x 8 macro for the tags
would take about 0.04 mm2 where the flops take about 0.1 mm2, but it would hold the tags
without ECC in a RAM, so we kept them in flops like the ownership bits.

Registered read outputs and ownership checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every port of the buffer is a registered boundary (specification, Timing at unit
boundaries), and the buffer now drives its read outputs from registers. Before this change
the read FIFO held the rows as they came from the data macro, and the SECDED correction, the
empty-row test and the bad flag were formed behind the FIFO's read select, so
``make synth-pc_cbuf_in`` missed by 2.29 ns from ``u_read.u_fifo.read_ptr[0]`` to
``rd_row[50]``. Inside ``pc_inq`` the worst path ran from the ownership bits
(``u_cbuf.u_free.owned[254]``) to the error register (``u_cbuf.err[8]``), at -8.13 ns.

- The reader corrects each row and its trailer in the cycle in which they land from the
  macros, and writes the corrected row, CRC, bad flag and error details into a FIFO of three
  entries that shift towards the head. The head entry drives ``rd_row``, ``rd_wmask``,
  ``rd_last`` and ``rd_crc`` directly. ``rd_bad`` adds one gate for the poison left by an
  earlier row of the packet, and ``rd_valid`` is a register of its own. A row is still
  offered two cycles after its read is issued, so no latency changes (the unit testbench
  measures the first row two cycles after ``rd_start`` on both buffers).
- The pop and push audits, the lost-cell compare of the sweep and the residency check still
  raise the fault in the cycle in which they are made. Their error events are registered
  and go out one cycle later, each with its own code and cell. The lost and stale cells are
  found by a tree of pairs, eight levels deep, where synthesis had built a chain of 256
  stages from the loop.
- The error register takes the most severe event from a comparison of every pair of sources
  at once, instead of a chain of seven compares.
- The cell-link and data-row scrubs compare their write-back with the reader's cell from
  registers. When the reader takes its cell from the link read of that cycle, the write-back
  waits a cycle, so the link decoder no longer sits in front of the scrub state.

Measured with ``make synth-pc_cbuf_in synth-pc_cbuf_out NPROC=2`` and ``make synth-pc_inq
NPROC=2``, before on commit ``1e7c8b6`` (whose buffer is that of ``7200bfd``) and after on
commit ``e60b484``. The ``pc_inq`` figure before is that of ``7200bfd`` in After the
registered boundaries. Area holds the macros, and slack is the layout estimate in ns.

======================  ========  =========  ========  =======
Block                   Cells     Registers  Area mm2  Slack
======================  ========  =========  ========  =======
pc_cbuf_in, before        45,196      6,788     1.977    -2.29
pc_cbuf_in, after         43,105      6,761     1.957    +0.10
pc_cbuf_out, before       26,278      3,645     1.433    -2.20
pc_cbuf_out, after        24,022      3,614     1.409    +0.01
pc_inq, before            66,567      9,310     2.277    -8.13
pc_inq, after             65,347      9,283     2.267    -1.45
======================  ========  =========  ========  =======

Both buffers now meet the clock alone with no timing exception. The latest paths of the
input buffer run from the cell-link macro through the link decoder into the chain check's
tag read register (+0.10 ns), from the data macro through the row decoder into the read
FIFO (+0.11 ns), from the packet-header macro through its decoder and the event pick into
the packet-link scrub (+0.12 ns), and from the head-packet registers to ``head_hdr``
(+0.15 ns). The output buffer's latest paths are the packet-header macro into its two
scrubs, which wait for a cycle with no other event (+0.01 ns), and ``head_hdr`` (+0.06 ns).
Runs on the two commits before (``93210d7`` and ``9ce3447``), which differed in how a null
row is masked and in the cycle of the ownership fault, gave +0.05 and +0.01 ns for the input
buffer and +0.05 and +0.09 ns for the output buffer, so these figures move by about 0.1 ns
from run to run.

``pc_inq`` still misses, by 1.45 ns, on its own path from ``cfg.port_fence`` to
``req.head_valid``, port to port. Since its clock is out of reach, synthesis leaves the
other paths at what it reaches. The buffer's worst paths inside the unit are then the
cell-link macro into the tag read register (-0.72 ns) and the packet-header macro through
its decoder into the error register (-0.69 ns), both of which meet in the buffer alone,
followed by the unit's port reset and fence inputs through its dequeue into the buffer's
queue counts (``cfg.port_rst`` to ``u_cbuf.u_queue.q_pkts``, -0.54 ns). In the timing of the
whole netlist, with less repair, the fence input also reaches the packet-link scrub and the
error register of the buffer at -1.7 ns.

On commit ``e60b484`` the cell-buffer testbench passes all its runs (``unit-cbuf`` and
``unit-cbuf-s2`` with 34 tests each, ``unit-cbuf-chain``, ``unit-cbuf-residency`` and
``unit-cbuf-discard``), and both buffers show the first row two cycles after ``rd_start``.
An earlier version that also raised the ownership fault a cycle late failed the checker's
conservation assertion (``a_free_reserved_owned``) during the audit test of the output
buffer on seeds 1 and 2, so the fault is raised in the cycle of the check. The input-queue testbench (seeds 1, 2 and 4) and the output-queue testbench
(seeds 1 and 2) pass on ``e60b484``. The fabric
scenarios ``pointer-error``, ``sram``, ``uniform`` and ``idle-latency`` on single, and
``idle-latency`` on leaf4spine2, passed on ``93210d7``, with the header out 18 cycles after
the header in at worst on both topologies (limit 24).

Tag SECDED and registered head outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The chain tags now carry SECDED of their own, so the tag arrays are 256 x 13 and 128 x 12
flops. The encoder sits on the tag write at the pop, and the decoder between the tag read
register and the compare of the next cycle, so the tag read itself is unchanged. We kept the
tags in flops, because their read address comes from the link decoder on the latest path of
the buffer, and a macro in its place was not tried.

The head outputs of every queue (``head_valid``, ``head_hdr``, ``head_cell``) are now flops
of their own. Each cycle they take the value that the head slot will hold after the clock:
the header that lands from the fetch, the header bypassed at the commit, or the other slot
when the head leaves. The two header slots stay as they were, so ``head_valid`` is the same
in every cycle as before, and so are ``head_hdr`` and ``head_cell`` whenever ``head_valid``
is set. The checker compares the flops with the slot they copy (``a_head_valid_copy``,
``a_head_copy``). The copies cost 876 flops at the input and 360 at the output.

Measured with ``make synth-pc_cbuf_in synth-pc_cbuf_out NPROC=2``, before on commit
``ae48bd7``, then on ``92666e4`` with both changes and on ``15d4570`` with the reset left
out of the head select. Area holds the macros, and slack is the layout estimate in ns.

=========================  ========  =========  ========  =======
Block                      Cells     Registers  Area mm2  Slack
=========================  ========  =========  ========  =======
pc_cbuf_in, ``ae48bd7``      43,105      6,761     1.957    +0.10
pc_cbuf_in, ``92666e4``      53,054      8,922     2.132    +0.07
pc_cbuf_in, ``15d4570``      53,500      8,922     2.133   +0.006
pc_cbuf_out, ``ae48bd7``     24,022      3,614     1.409    +0.01
pc_cbuf_out, ``92666e4``     28,581      4,619     1.492    +0.05
pc_cbuf_out, ``15d4570``     28,416      4,619     1.490    +0.02
=========================  ========  =========  ========  =======

Both buffers meet the clock alone, and the head outputs have left the latest paths of both.
On ``15d4570`` the latest path of the input buffer runs from ``enq_valid`` through the
bypass into the head copy (``u_queue.head_hdr[370]``), followed by the packet-header macro
into the header slots (+0.03 ns) and the data macro into the read FIFO (+0.03 ns). The
latest output ports are ``ready`` and ``rd_start_ready`` (+0.07 ns). The latest paths of the
output buffer run from ``enq_valid`` into the free-list read pointer (+0.02 ns) and from
the packet-header macro into the error register (+0.02 ns). These figures move by about
0.1 ns from run to run (Registered read outputs and ownership checks).

The first version also took the reset into the select of the copies, so that they matched
the slot in the cycle after a reset as well. Its layout (``make pnr-pc_cbuf_in NPROC=2`` on
``92666e4``) missed by 0.179 ns at the slow corner (TNS -1.248 ns, hold and the fast corner
met, no router DRC), on ``rst_n`` through the hold buffers of the input and the select into
``u_queue.head_hdr[664]``. The reset is now left out of the select, so the header and cell
copies may differ from the slot for one cycle after a reset, while ``head_valid`` is low.

The layout of ``15d4570`` (``make pnr-pc_cbuf_in NPROC=2``, 28 minutes on the shared machine)
meets the clock at both corners with every net routed and no router DRC: setup +0.102 ns and
hold +0.496 ns at the slow corner, setup +1.209 ns and hold +0.162 ns at the fast one, 80,003
cells on a 4.02 mm2 die at 64% utilization. The routed netlist was proved equal. The
layout of ``pc_cbuf_out`` was not run again.

On ``15d4570`` the cell-buffer testbench passes all its runs: ``unit-cbuf`` and
``unit-cbuf-s2`` with 36 tests each, ``unit-cbuf-chain``, ``unit-cbuf-tag``,
``unit-cbuf-residency``, ``unit-cbuf-discard`` and ``unit-cbuf-sweep``. ``unit-cbuf-tag``
failed, as it should, on a copy whose chain check compared the raw tag without correction:
single flips gave false ``AUDIT_LINK`` flushes, and a rewritten link whose flipped tag
showed the cell left freed 7 to 9 cells before the flush.

The fabric scenarios that use the buffer pass on ``15d4570`` with the fault harness of
``87fd3dd``, which reads the tag's cell from the low bits of its code: ``pointer-error``
(``AUDIT_LINK`` 468 cycles after the rewrite), ``sram``, ``idle-latency`` (header out 18
cycles after header in, limit 24), ``uniform``, ``reset`` and ``port-reset``, all on single.
