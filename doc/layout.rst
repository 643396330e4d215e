..
   ==========================================================================
   layout.rst
   Layout of the units and proofs of the routed netlists
   ==========================================================================

###################################
Layout
###################################

1. Design
=========

The full-size design is far past 40,000 cells, so it is laid out unit by
unit. Each unit is synthesized alone with the layout's constraints and taken
through the stock OpenROAD flow on ASAP7, from its netlist to GDS, with a
slow and a fast corner. Every unit reads the same settings
(``syn/config.mk``) and the same constraints (``syn/zf.sdc``). zf_bufctl
holds 52 RAMs and zf_tx 15. They come from the RAM wrapper as the platform's
``fakeram_256x64``, whose LEF and Liberty files the settings name, and the
flow places them.

``make pnr`` lays out every unit in turn and prints the table of section 5.
One unit is laid out by ``make build/pnr/<unit>/pnr.res``, which writes PASS
or FAIL, and its routed netlist is proved equal to its RTL by ``make
build/pnr/<unit>/eq.res``. The proofs are not part of ``make pnr`` or of CI.
The tools and options behind these targets are listed in tools/README.rst.

2. Settings
===========

The flow settings that differ from the platform's defaults are given in the
next table.

.. table:: Flow settings

   =====================  ===========  ==============================================
   Variable               Value        Reason
   =====================  ===========  ==============================================
   ``CORNERS``            WC BC        Slow (SS, 0.63 V, 100 C) and fast (FF, 0.77 V,
                                       25 C) libraries, both timed after routing
   ``CORE_UTILIZATION``   40           Room for hold buffers and the clock tree
   ``CORE_UTILIZATION``   10           zf_regs only, whose 631 ports need the edge
   ``CORE_UTILIZATION``   7            zf_rx_map only, whose 16,755 ports need the
                                       edge
   ``CORE_UTILIZATION``   12           zf_sched only, whose 18,076 ports need the
                                       edge
   ``PLACE_DENSITY``      0.55         Spreads the datapaths for routing
   ``HOLD_SLACK_MARGIN``  20 ps        Hold repair aims past zero
   ``TNS_END_PERCENT``    100          Setup repair works on every failing endpoint
   ``MACRO_PLACE_HALO``   2 2 um       Channel around each RAM
   =====================  ===========  ==============================================

A report hook (``syn/corner_report.tcl``) runs after the flow's final report.
It writes the worst setup and hold slack of each corner, the count of signal
nets with two or more pins and no wire, and every input or output port that
lacks a minimum or maximum delay.

3. Constraints
==============

One clock, ``core_clk`` on ``i_clk``, runs at 425 MHz. The values of the
constraints are given in the next table.

.. table:: Constraints

   =========================  ==========  ======================================
   Constraint                 Value (ps)  Applies to
   =========================  ==========  ======================================
   Period                     2,353       ``core_clk``
   Setup uncertainty          50          ``core_clk``
   Hold uncertainty           20          ``core_clk``
   Input delay, maximum       588         Every input but ``i_clk``
   Input delay, minimum       30          Every input but ``i_clk``, from the
                                          clock at a register of the unit
   Output delay, maximum      588         Every output
   Output delay, minimum      0           Every output
   Clock gating setup, hold   50, 20      Gate enables in zf_sched
   =========================  ==========  ======================================

Each side of a unit port gets a quarter of the period. The minimum input
delay stands for a register of the neighbouring unit, which hangs on the same
balanced clock tree and so launches when the clock reaches the unit's own
registers. It is therefore referred to the clock pin of one register of the
unit (``set_input_delay -reference_pin``), so that it carries the insertion
delay of the tree once the tree is built. The 30 ps lie below the fast
corner's clock-to-output time of the smallest register (about 34 ps), and the
hold uncertainty covers the skew between leaves. The constraints pick the
first standard-cell register that the timer lists. The maximum delays and the
minimum output delay are referred to the clock edge at ``i_clk``. Hold
uncertainty leaves out the period jitter, because launch and capture of a
hold check see the same edge.

The reset ``i_rst_n`` is synchronous and comes from a register, so the
layout times it as a data input with the same delays. The synthesis runs of
single units cut it by a false path and leave its buffer tree to the layout.
The layout settings and the full-size synthesis run select the timed reset
with ``ZF_RESET_TIMED`` (section 7.3). There are no other timing exceptions.

4. Pass rules
=============

A unit passes when all of these hold after routing:

* every signal net is routed,
* the router reports no DRC violation,
* setup and hold slack are zero or positive at both corners,
* every port but ``i_clk`` has a minimum and a maximum delay.

``scripts/pnr_report.py`` reads the flow's metrics of the final stage, the
router's DRC report and the hook's report. A missing report, a missing
section or a line that it cannot parse fails the unit, as does any broken
rule.

A routed netlist is compared with the RTL of its unit from a reset, with
``i_rst_n`` held low for two cycles, because the layout merges and rebuilds
registers that then match the RTL only from a reset state. It passes only
when the equivalence checker ends with a proof. A run that ends without an
answer, or past its budget of time or memory, fails. The budgets are one hour
and 8 GB unless ``EQ_WALL`` (seconds) or ``EQ_RSS_GB`` give others.

5. Results
==========

The units were laid out one at a time by ``make pnr`` (``make
build/pnr/<unit>/pnr.res`` for one unit), and each routed netlist was proved
equal to its RTL by ``make build/pnr/<unit>/eq.res``. The next table gives
the results, with the commit whose RTL and constraints each layout came
from. Slack is given in ps, and the proof time is the equivalence checker's
own wall time. Every unit has all nets routed and no DRC violation. The RTL
and constraints of the units laid out at bc33574 and b705e22 are unchanged
at b2110fb, where zf_bufctl, zf_xupd and zf_rx_out were laid out again
after the flip path rework (one flip engine per macro, outer flip store of
272 positions, correction events of 7 bits). zf_bufctl was laid out once more
at aad7478, with the block tags in its queues and the pending counts per
block. zf_rx_out and zf_inner were laid out again at 1c7412f, after the
border registers of zf_rx_out and the new matrix register of zf_inner
(section 7), zf_regs at db25c58 with the INT_ERROR register and the read
data register's capture ranked above its reset load, and zf_xupd at
676b67c with the block tags, the detection of full flip store banks and
group FIFOs, and the write count of the flip stores taken from the write
pointer. The proofs of zf_rx_out, zf_inner and zf_xupd ran on a loaded
machine, zf_rx_out with one thread.

.. table:: Layout results

   ===========  =======  =======  ==========  ========  =======  ========  =======  =========
   Unit         Commit   Cells    Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  Proof (s)
   ===========  =======  =======  ==========  ========  =======  ========  =======  =========
   zf_rx_out    1c7412f  9,920    1,287       +941      +43      +1402     +20      12
   zf_regs      db25c58  1,223    133         +737      +40      +937      +22      1
   zf_rx_align  bc33574  19,617   2,842       +1150     +40      +1503     +18      9
   zf_inner     1c7412f  51,767   6,751       +707      +31      +1404     +18      54
   zf_tx        bc33574  66,485   11,497      +1061     +19      +1421     +8       15
   zf_rx_map    bc33574  106,569  15,944      +484      +21      +1127     +18      27
   zf_bufctl    aad7478  64,065   8,630       +544      +17      +849      +13      37
   zf_sched     bc33574  252,473  35,051      +227      +45      +867      +15      97
   zf_outer     bc33574  285,046  39,462      +317      +16      +1110     +8       438
   zf_xupd      676b67c  245,859  32,684      +562      +8       +1170     +15      214
   ===========  =======  =======  ==========  ========  =======  ========  =======  =========

6. Limits
=========

Each unit is timed against its own clock tree. The minimum input delay
assumes that the neighbouring register sees the clock within the hold
uncertainty of the unit's own registers, and the maximum delays take no
account of the insertion delay. Input paths are therefore timed with the
insertion delay to spare and output paths with it lost. Setup and hold across
a unit boundary must be checked again when the units are laid out together.

On the global routes of zf_sched, hold repair finds 21,559 endpoints short by
up to 36 ps, the worst in the syndrome banks, and stops at the flow's
limit of 45,281 buffers. After detailed routing every path meets hold, with
the worst on an input of the banks, but the buffers stay and are counted in
its cells.

zf_rx_map alone is set by its ports, so its core is mostly empty and its
ports lie far from its logic. The buffers on those long wires are counted in
its cells too. Laid out within the design, its syndrome outputs would run to
zf_sched instead of to the die edge.

7. Unit borders
===============

7.1 Rule
--------

The constraints give each side of a unit port a quarter of the period,
588 ps (section 3). A path from one unit into another must leave its
launching unit within 588 ps of the clock edge, counted to the output pin
that drives the net between the units. From that net it must reach its
capturing register, with the register's setup time, within another 588 ps.
The clock uncertainty is counted once for the whole path and on neither side.
A path that takes more on one side is fixed in the RTL of the unit on that
side by a register at the border, and never by a constraint or an exception.

The full-size run of ``make synth`` times both sides of every net between two
kept units against the quarter period once the design is built, and its log
lists the worst endpoint of each pair of units and every endpoint over the
budget (tools/README.rst). The full-size synthesis sees no border inside the
design, so it may spend time on either side, and a side can exceed the budget
while the whole path meets the clock. Its figures with an ideal clock move by
up to about 300 ps between builds of nearly the same RTL.

7.2 Result
----------

The figures below come from the full-size run of ``make synth`` on the RTL of
commit db25c58. The design missed the clock by 86.3 ps with an ideal clock,
inside the group ports of zf_xupd. Every border side over the budget is
given in the next table, worst first within each side, with the slack of
that side against 588 ps. The run on the RTL of commit 676b67c, with the
reset cut, gave figures within about 420 ps of these, with the launch side
of zf_rx_out into zf_regs over the budget and the last side of each list
within it.

.. table:: Border sides over the budget

   ===========  ===========  =======  ==========  ===============================  ===========
   From         To           Side     Slack (ps)  Worst endpoint or start          Unit to fix
   ===========  ===========  =======  ==========  ===============================  ===========
   zf_bufctl    zf_xupd      launch   -689        from ``take_item_r``             zf_bufctl
   zf_sched     zf_inner     launch   -349        from ``phase_r`` of a lane       zf_sched
   zf_xupd      zf_sched     launch   -280        from ``join_r`` of a group       zf_xupd
   zf_sched     zf_outer     launch   -55         from ``phase_r`` of a lane       zf_sched
   zf_sched     zf_xupd      launch   -30         from ``occupied_r`` of a lane    zf_sched
   zf_inner     zf_xupd      receive  -951        ``p_r`` of an inner map          zf_xupd
   zf_sched     zf_outer     receive  -913        ``dec_r``                        zf_outer
   zf_xupd      zf_sched     receive  -861        ``syn_inv_r`` of an inner bank   zf_sched
   zf_rx_map    zf_sched     receive  -642        clock gate of an outer bank      zf_sched
   zf_sched     zf_xupd      receive  -536        ``start_round_room_r``           zf_xupd
   zf_sched     zf_inner     receive  -389        ``s1_cube_r`` (``S1^3``)         zf_inner
   zf_rx_align  zf_rx_map    receive  -293        ``column``                       zf_rx_map
   zf_xupd      zf_bufctl    receive  -248        ``take_r``                       zf_bufctl
   zf_outer     zf_xupd      receive  -236        ``class_start_r`` of a map       zf_xupd
   zf_rx_align  zf_bufctl    receive  -170        ``busy_later``                   zf_bufctl
   zf_regs      zf_rx_align  receive  -48         ``lof_r``                        zf_rx_align
   zf_bufctl    zf_xupd      receive  -8          ``flip_r``                       zf_xupd
   ===========  ===========  =======  ==========  ===============================  ===========

None of these sides was given a register in this release. Each register at a
border of the decoder units adds a cycle to the lane chain, whose two worst
halves take 266 of their 272 cycles (specification 8.3), so the fix belongs
to a rework of the lane budget and is listed as a known issue.

The snapshot request of zf_regs also leaves that unit 270 ps late, but its
path starts at the APB ports (``i_paddr`` at worst), whose input delay takes
the first quarter, so it belongs to the port constraints of the full design
rather than to a unit border. The log also lists the reset inverters of
zf_top and the gates of two event fields as a place of their own, whose
reset sides are given in section 7.3.

zf_rx_out registers the aligned word's valid and tag, the counter events and
the snapshot request at its border, and every side of its ports is within the
budget. Its sides are given in the next table.

.. table:: Border sides of zf_rx_out and zf_inner

   ===========  ===========  =======  ==========  =================================
   From         To           Side     Slack (ps)  Worst endpoint or start
   ===========  ===========  =======  ==========  =================================
   zf_bufctl    zf_rx_out    receive  +165        ``out_index_r``
   zf_rx_align  zf_rx_out    receive  +497        ``in_valid_r``
   zf_xupd      zf_rx_out    receive  +526        ``evt_r``
   zf_sched     zf_rx_out    receive  +523        ``evt_r``
   zf_regs      zf_rx_out    receive  +526        ``take_r``
   zf_rx_out    zf_regs      launch   +15         from ``take_r``
   zf_inner     zf_xupd      launch   +62         from ``cw_valid_r``
   zf_sched     zf_inner     receive  -389        ``s1_cube_r`` (``S1^3``)
   ===========  ===========  =======  ==========  =================================

The syndromes of zf_sched enter zf_inner without a register, and stage 1
forms ``S1^3`` from the ports. A register at that border, on either side,
adds a cycle between the scheduler's read of a group and the decode result,
which ``INNER_LATENCY`` and the scheduler's window bound hold, so it was not
added. The other sides over the budget belong to units outside this change.

7.3 Reset
---------

The block's reset reaches every unit through two inverters that synthesis
builds in zf_top. Each unit is laid out with its reset pin due a quarter
period after the clock edge, like any other input. The full-size run of
``make synth`` times the reset (section 3) and then its written netlist,
with wires by fan-out, from the block's ``i_rst_n`` with its own
quarter-period input delay through those inverters to the first pins inside
each unit, against that quarter period. It also times the whole path from
the port to every reset register against the clock. The figures
of the next table come from that run on the RTL of commit db25c58.

.. table:: Reset sides

   ==================================  ==========  ====================================
   Side                                Slack (ps)  Worst endpoint
   ==================================  ==========  ====================================
   Fan-out of zf_top to every unit     -185        Reset pin of each unit, at 773 ps
   Port to reset registers, by clock   +277        ``round_room_r`` of zf_xupd
   Receive side into zf_outer          -364        ``scan_mask_r``
   Receive side into zf_xupd           -363        ``round_room_r``
   Receive side into zf_regs           -146        ``o_pslverr``
   ==================================  ==========  ====================================

The inverters of zf_top take 185 ps and reach all ten units at 773 ps after
the clock edge. The input delay of the block's port already takes the whole
quarter period that the unit layouts give their reset pins, so the fan-out
has no budget of its own, and every unit's pin is reached 185 ps later than
its layout assumed. This is a known issue of the release. It closes if the
block's reset is required at its port within 403 ps of the clock edge
instead of 588 ps, or with a reset register in zf_top, which would delay
the reset of every unit by one cycle alike. The whole path from the port
meets the clock with 277 ps to spare at worst, so by this timing every unit
leaves reset on the same edge.

The receive sides run from each unit's first reset pin to its registers, or
to ``o_pslverr``, which zf_regs drives from the reset without a register.
They come from the border section of the same log, timed within synthesis
with the reset trees that it built and that the layout builds again. The
other seven units are within the budget. Each unit layout times these paths
from its reset pin with the quarter-period input delay, and every one met
them (section 5).
