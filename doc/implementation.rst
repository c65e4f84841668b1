Implementation
==============

The switch is built for IHP SG13G2 at 96 MHz, one clock. Synthesis maps the RTL onto the
SG13G2 standard cells at the slow corner (1.08 V, 125 C). Every array above 4,096 bits sits in
a two-port SRAM macro (``RM_IHPSG13_2P_*``), whose slow Liberty and LEF go into the same run.
Smaller arrays, the free lists and the next-cell pointers are flops. The layout runs the stock
OpenROAD-flow-scripts on one block at a time, timed at the slow and the fast corner
(1.32 V, -40 C for the cells and -55 C for the macros). The tools and their versions are
listed in ``tools/README.rst``.

Constraints
-----------

All blocks share ``syn/pc_switch.sdc``. A unit synthesized or laid out on its own gets the
same port budgets as the switch top. Inside the switch its ports face other units instead,
so a unit that meets the clock alone can still miss it in the switch.

=======================  =========================================================
Item                     Value
=======================  =========================================================
Clock ``clk``            10.417 ns (96 MHz)
Clock uncertainty        0.25 ns
Input delay              max 3.44 ns (a third of the period; ``rst_n`` 1.04 ns), min 0.2 ns
Output delay             max 3.44 ns, min 0.2 ns
Input drive              ``sg13g2_buf_4``
Output load              0.02 pF
=======================  =========================================================

The links and the PHY handshake are registered at both ends, and APB gets the same budget.
There are no timing exceptions. ``rst_n`` has a maximum input delay of a tenth of the period,
because it comes from the chip's reset synchronizer beside the switch and must then reach
every control flop through its buffer tree. The figures below were measured before this
budget was set.

Flow
----

- ``make elab`` reads the whole design and refuses latches, combinational loops, and
  undriven or multiply driven nets. The SRAM simulation models are trusted files and the
  macros stay black boxes.
- ``make synth`` synthesizes ``pc_switch`` whole and reports its area, cells and worst
  paths. ``make synth-BLOCK`` does the same for one unit, and ``make synth-units`` for all.
  ``pc_cbuf`` is built twice, as ``pc_cbuf_in`` (256 cells, 12 queues) and
  ``pc_cbuf_out`` (128 cells, 5 queues).
- ``make pnr`` takes each block of ``PNR_BLOCKS`` through synthesis, placement and routing
  with ``syn/config.mk``. It then proves the synthesized netlist equal to the RTL for every run
that starts with a reset, and the routed netlist equal to the synthesized one register by
register. It fails on a
  router DRC violation, an unrouted net, a negative setup or hold slack at either corner, or
  a failed equivalence check. ``make pnr-BLOCK`` runs one block.

The whole switch holds about 1.2 million cells, far above the 40,000 at which we lay out
unit by unit. Every unit uses the same config and SDC. The SRAM macros get a power grid of
their own in ``syn/pdn.tcl``, where Metal5 stripes cross their Metal4 supply pins and join
the TopMetal1 straps of the core grid. Both ``VDD!`` and ``VDDARRAY!`` go to ``VDD``.

Synthesis results
-----------------

Slack is the synthesis estimate of the layout at the slow corner. A negative figure is a miss.
Area holds the macros.

==================  ==========  =========  ==========  ======  =======  ==========================
Block               Cells       Flops      Area mm2    Macros  Slack    Make target
==================  ==========  =========  ==========  ======  =======  ==========================
pc_lrx                   1,831        365       0.035       0    +0.26  ``make synth-pc_lrx``
pc_ltx                  15,290      3,298       0.501       3    +0.27  ``make synth-pc_ltx``
pc_fc                    2,135        344       0.033       0    +0.08  ``make synth-pc_fc``
pc_inq                  69,227     13,599       2.238      10    +0.10  ``make synth-pc_inq``
pc_outq                 50,415      7,870       1.605      10    +0.04  ``make synth-pc_outq``
pc_cbuf_in              67,111     13,215       2.203      10    +0.06  ``make synth-pc_cbuf_in``
pc_cbuf_out             34,925      6,502       1.402      10    +0.03  ``make synth-pc_cbuf_out``
pc_alloc                44,957      1,240       0.493       0    -1.45  ``make synth-pc_alloc``
pc_xbar                 14,335      1,664       0.211       0    +0.01  ``make synth-pc_xbar``
pc_notify                  435         42       0.006       0    +0.02  ``make synth-pc_notify``
pc_ras                   5,554      1,601       0.116       0    +0.69  ``make synth-pc_ras``
pc_csr                  22,541      2,385       0.298       0    +0.03  ``make synth-pc_csr``
pc_switch            1,190,122    207,568      36.355     184    -7.84  ``make synth``
==================  ==========  =========  ==========  ======  =======  ==========================

Layout results
--------------

Each row is one run of ``make pnr-BLOCK``. Cells count standard cells after repair and clock
tree synthesis, without fill. Every run listed has every net routed and no router DRC
violation. The last column says whether the routed netlist was proved equal to its RTL.

==================  =======  ========  ==========  =========  ==========  =========  ========
Block               Cells    Die mm2   Setup slow  Hold slow  Setup fast  Hold fast  Equal
==================  =======  ========  ==========  =========  ==========  =========  ========
pc_lrx                2,728     0.109       2.356      0.608       5.171      0.185  yes
pc_ltx               22,136     1.334       1.089      0.437       2.422      0.134  yes
pc_fc                 2,885     0.103       1.133      0.635       2.991      0.195  yes
pc_xbar              23,606     0.580       1.023      0.705       2.382      0.199  yes
pc_notify               852     0.025       0.798      0.601       2.260      0.224  yes
pc_ras               10,845     0.329       3.927      0.600       5.560      0.165  yes
pc_csr               27,517     0.806       0.698      0.673       2.317      0.184  yes
pc_cbuf_out          50,987     3.638       0.346      0.473       2.403      0.155  yes
pc_alloc             58,859     1.312      -0.924      0.677       1.598      0.187  not run
==================  =======  ========  ==========  =========  ==========  =========  ========

Slacks are in ns, from the parasitics extracted after routing.

Open issues
-----------

The switch does not yet meet 96 MHz, so ``make synth`` and ``make pnr`` fail. We keep the
clock and fix the paths in the RTL.

- After the first round of fixes (registered grants in ``pc_alloc``, a registered transmit
  room in ``pc_fc``, a registered available-cell count in ``pc_inq``, registered APB writes
  in ``pc_csr``, a later header fetch in ``pc_cbuf`` and the reset budget), ``make synth``
  gives 1,293,696 cells with 216,283 flops and misses the clock by 3.54 ns, down from
  7.84 ns. The worst path now runs from the input CAM of ``pc_inq`` through the lookup into
  the queue cell counts of its ``pc_cbuf``, which is the commit made in the lookup cycle. The
  table above was measured before these fixes.
- ``make synth-pc_alloc`` now meets the clock with 0.11 ns to spare. Its layout has not been
  run again since the change, and it missed by 0.92 ns before.
- ``pc_inq``, ``pc_outq``, ``pc_cbuf_in`` and ``pc_alloc`` are above 40,000 cells. Of these,
  only ``pc_alloc`` has been laid out. ``pc_cbuf_out`` is the input buffer at half its size
  and with 5 queues in place of 12.
- The layout and equivalence results above predate the timing fixes of ``pc_fc``,
  ``pc_csr`` and ``pc_cbuf``.
- The free lists and next-cell pointers of the eight ``pc_cbuf`` pairs are flops and make up
  about 60% of the gates of the switch, by the count that synthesis prints.
- The synthesized netlist has not been run in the simulator from unknown values.
