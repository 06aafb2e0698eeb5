=========================
Besra-NPU implementation
=========================

We take the block through the OpenROAD flow on ASAP7 in two ways. ``make synth``
synthesizes the whole full-size build (16 lanes by 64 streams) and times it before
placement. ``make pnr`` lays out each unit on its own at the proof size, through
routing, at the WC and BC corners. Both come from one flow config (``syn/config.mk``)
and one set of constraints (``syn/constraint.sdc``), on one clock of 2,500 ps (400 MHz).
Neither runs in CI, and the flow itself is not part of the repository.

A figure below names the make target that measured it. A layout or synthesis figure is
of the current RTL, timed against the current constraints, unless it says otherwise.

Status
======

The requirements set two targets for the implementation, and the table gives them
against the last runs.

.. list-table::
   :header-rows: 1
   :widths: 24 32 28 16

   * - figure
     - result
     - target
     - measured by
   * - full-size synthesis, setup at 2,500 ps at the WC corner before placement, resets
       excluded
     - WNS +768.3 ps, TNS 0, no unconstrained endpoint, worst path from the
       scheduler's step command to its completion record
     - the full size synthesized and timed at one clock near 400 MHz, failing paths
       fixed in the RTL (Requirements, Verification and sign-off)
     - ``make synth``
   * - layout of each unit at the proof size, 2,500 ps, WC and BC, ports timed against
       the clock at the unit's own flops
     - on the current RTL, opbuf, contain, state, mac, host_if, sched, job_fetch, cell,
       wdec_unpack, wdec_queue, act_lane, act, dma_wfeed and dma_wrport routed, each
       meeting every check against the current constraints, with a worst setup WNS of
       +243.2 ps (wdec_unpack, WC), a worst hold WNS of +1.8 ps (wdec_queue, BC), and
       no router DRC violation or unrouted net. The parents wdec and dma are not signed
       off, because wdec has not been routed past global routing and the second
       routing of dma has not run in its current form (see Results), so the target is
       missed. Each unit ran as ``make pnr-UNIT`` and was timed again by ``make
       pnr-report-UNIT`` where it ran under the earlier minimum delays, and ``make
       pnr`` has not run as one.
     - every unit routed, no router DRC violation, no negative setup or hold slack at
       the slow and fast corners, at 2,500 ps with separate minimum and maximum delays
       on all ports (Requirements, Verification and sign-off)
     - ``make pnr-UNIT`` for each unit, timed again by ``make pnr-report-UNIT``

Synthesis
=========

``make synth`` runs the flow through synthesis with ``syn/config_synth.mk``, which is
``syn/config.mk`` with the full-size defines, and then ``syn/report``. The frontend is
slang, and each unit is mapped on its own (``SYNTH_HIERARCHICAL``), because ABC ran out
of memory on the flat full-size design. ABC maps with its area script, because the speed
script had not finished the full-size activation unit of the one-engine RTL alone
(330,000 gates) after 15 minutes, where the area script took 8. Its paths can be
somewhat slower than the speed script's.

``syn/report`` prints the cells and area of every unit and times the netlist with
OpenSTA at 2,500 ps at the WC corner, with the ten worst paths, the RAM macros and the
flow's checks. Resets are left out of that timing, because they are not buffered before
placement. No wire load is applied before placement, so the slack is optimistic by the
wires.

The run took 76 minutes, 73 of them in Yosys on one core (10.5 GB at its peak), with a
peak of 13.5 GB in the step that links the netlist and writes its database. The flow
found no latch, loop, unmapped cell or net with two drivers, and no memory was left to
flops. Every path met setup, and its timing is given in Status. The units of a row
engine are summed over both engines.

.. list-table:: Full-size synthesis, ``make synth``
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
   * - host_if
     - 62,630
     - 8,986
   * - job_fetch
     - 64,070
     - 19,899
   * - sched
     - 174,838
     - 22,030
   * - dma
     - 152,903
     - 36,876
   * - wdec
     - 71,641
     - 27,329
   * - opbuf
     - 126,892
     - 211,165
   * - mac (two engines)
     - 2,018,680
     - 233,960
   * - act (two engines)
     - 931,233
     - 106,459
   * - cell (two engines)
     - 661,931
     - 78,796
   * - state
     - 59,196
     - 23,063
   * - contain
     - 64,251
     - 9,210
   * - whole block
     - 4,388,361
     - 777,825

The area includes 180 RAM macros: 152 of 64 x 256, 8 of 256 x 256 and 20 register files
of 64 x 64 (the weight decoder's group queues, five tiles a bank). Release 1.0 had
2,447,463 cells and 112 macros.

RAM macros
==========

Every RAM of the design sits behind one of two wrappers. ``bnp_ram_1p`` has one port
with registered read data. With ``BNP_ASAP7_MACROS`` it is tiled from the platform's
fakeram macros (64 x 256, 128 x 64 and 256 x 256), because synthesis refuses arrays over
4,096 bits, and without it the wrapper is a behavioural model. An array below the
smallest macro depth (64) stays in flops, which happens only at the proof size.
``bnp_ram_1r1w`` has one write and one read port. With ``BNP_ASAP7_MACROS`` an array
of depth 64 and over 4,096 bits is tiled from the platform's 1R1W register file
``fakeregfile_64x64``, 64 bits of the word to a tile, and a smaller array stays in
flops. Only the group queues of the weight decoder are that large. Each of their four
banks is 64 groups of 314 bits at full size (five tiles), 146 at the pnr size (three)
and 118 at the proof size (two), so the decoder has 20 register-file macros at full
size and 8 when it is laid out on its own. The macro leaves a read of the entry
written in the same cycle undefined, so the queues never do that (Besra-NPU
architecture, Row engines). The flop model of the wrapper returns the old word there,
so simulation without the define cannot show such a read. ``syn/report`` counts the
register-file macros with the fakeram macros.

The config lists the four macros in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` with a
halo of 2 um. Their views come in one corner only, so the same macro timing is used at
WC and BC. The simulation models of the macros for the gate-level run are our own.

Layout
======

The pnr build (4 lanes by 8 streams) maps to about a million cells, because only the row
engine shrinks in it and every per-tenant table keeps its 16 tenants. That is far past
the 40,000 cells the flow routes as one block, so ``make pnr`` lays out each unit on its
own at the proof size of the package (2 lanes, streams, tenants, slots, layers and
frames). ``make pnr-UNIT`` runs one unit, with ``BNP_UNIT`` naming it in the config, and
``syn/report --pnr`` then reads the routed unit at both corners. It prints the
synthesized cells, setup and hold slack at WC and BC, area and utilization, the router's
DRC count, unrouted nets and the macros placed with their sizes, and fails when a report
is missing or a check fails. The check also needs a 2,500 ps clock, no unconstrained
endpoint and a DRC report that agrees with the router's own count.

The flow does not run a stage again when a file under ``syn/`` changes, so ``make
pnr-UNIT`` starts from an empty work folder. ``PNR_KEEP=1`` keeps the folder, to resume
a run that stopped part way. When every check passes, ``make pnr-UNIT`` writes
``signoff.txt`` in the unit's work folder with the figures, the commit and the files
changed under ``rtl/`` and ``syn/``.

A unit's interface ports become plain ports of the block
(``read_slang --allow-toplevel-iface-ports``). At the proof size arrays up to 8,192 bits
below the smallest macro depth stay in flops. The job fetcher's layer table and the
weight decoder's bias buffer are shallower than that depth at the proof size, so their
RAMs are padded to 64 entries and are macros there as in the full build. The die is
sized at 35% utilization with an aspect ratio of 1, and cells are placed at a density of
0.60. The scheduler and the DMA unit place their pins one track apart, because their
9,262 and 6,159 pins do not fit a die sized by utilization at the default of two. The
scheduler's die is also sized at 27% utilization, because its pins need a die about
111 um on a side. The decoder's unpack block keeps its 3,138 pins two tracks apart on a
die sized at 18% utilization, because one track apart left spacing violations between
neighbouring pins at its die edge.

The RTL keeps each unit small at the proof size by holding in macro RAMs what a chip
would hold in RAM and by sharing what one copy serves at the specified rate. The job
fetcher keeps its layer table in two macro RAMs written once per layer, and carries only
narrow fields through the layer pipeline. The weight decoder keeps its bias buffer in a
macro RAM read ahead into two beat registers, and its weight beat queue reorders slot
numbers rather than 512-bit beats. An arriving beat's slot is found from the registered
queue, so neither a pop nor a stop of the same cycle reaches the write of the 512-bit
store. The activation and cell units size their output requantizers to their 16-bit
inputs and read the output scale from the step queue by tag, and each stream lane of the
activation unit is its own module (``bnp_act_lane``). The DMA unit has one window check
for the five read clients (the weight stream first below its share) and one for the two
write clients, and each write port takes client beats through a two-beat intake queue.
The activation unit (55,915 cells after synthesis with its two lanes) and the DMA unit
(83,470 with its three blocks) still stay above 40,000, because what remains is the
arithmetic of one row per cycle and the 512-bit data paths and queues of seven clients,
so both are laid out from blocks. Their counts add up the synthesis steps of ``make
pnr-UNIT`` for the parent and for each block. The two-engine weight decoder is laid out
from blocks too (see Weight decoder from blocks).

Detailed routing times and memory are given for each unit in Results.

Constraints and the port timing model
-------------------------------------

``syn/constraint.sdc`` defines one clock on ``clk`` and gives every input and output its
own minimum and maximum delay. The AXI fabric and the reset synchronizer sit on the same
clock outside the block, and the maximum delays give them 30% of the cycle.

.. list-table::
   :header-rows: 1

   * - constraint
     - value
   * - clock period
     - 2,500 ps
   * - input delay, maximum and minimum (resets included)
     - 750 ps, 44 ps
   * - output delay, maximum and minimum
     - 750 ps, -44 ps
   * - input driver
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 4 fF

The minimum input delay stands for the earliest change that a sender can make at the
fast corner. The fastest flop of the library, ``DFFHQNx1_ASAP7_75t_R``, launches through
the input driver ``BUFx2_ASAP7_75t_R`` into a flop's D pin 44.86 ps after the clock
(30.84 ps from CLK to QN at the tables' smallest clock slew of 5 ps, and 14.02 ps
through the driver). STA builds the port from the minimum input delay and adds only the
driver's delay above zero load, 0.84 ps at that pin, so 44 ps is the latest whole value
that credits no change later than a sender makes. ``make min-launch`` times both in
OpenSTA against the value in ``syn/constraint.sdc`` and fails if the port would change
later than the sending flop. It gives 44.84 ps against 44.86 ps with one flop input on
the net, and 47.36 ps against 47.39 ps with four.

Every output must hold its value until 44 ps after the clock, and a unit's input from a
neighbouring unit is credited with exactly that, so no hold is counted twice where two
units meet. The 44 ps also covers the largest hold time of the flops that synthesis maps
to (33.8 ps, ``DFFHQNx2`` and ``DFFHQx4`` at BC) where the AXI fabric takes an output.
Every input pin of a RAM macro holds 50 ps in its single-corner view, which the unit
that owns the RAM repairs against its input credit.

Every delay is taken against the clock as it arrives at the unit's own flops, not
against the ideal clock. The SDC picks the clock pin of one of the unit's flops (the
first by name, never the clock pin of a RAM or a block) and gives it to every
``set_input_delay`` and ``set_output_delay`` as ``-reference_pin``. Before CTS that pin
has no latency and the model is the usual one. Note that the skew of the tree between
that flop and the others then shows up in the port slack. In the weight decoder's layout
on the one-engine RTL, one heavily loaded leaf buffer put the beat registers about 120
ps after the reference flop at WC, and its hold buffers covered that. After CTS the
launch of every input and the capture of every output move with the insertion delay of
the unit's tree at each corner, because in the chip the flops of the neighbouring units
that drive and take these ports hang on the same balanced tree. Timed against the ideal
clock instead, every flop or RAM pin fed from a port would need hold buffers for the
whole insertion delay (about 300 ps at WC), and every input path would get the same
amount as a setup credit that the chip does not have. ``syn/report --pnr`` fails when
the routed unit's SDC has lost the reference pin on any port.

``syn/report --pnr`` times the finished layout against ``syn/constraint.sdc`` as it
stands in the tree, not against the copy the flow took, and prints the minimum delays
and the reference pin of both. A layout made before a change of the port delays is
signed off again by ``make pnr-report-UNIT``, which runs only that report.

Hold is repaired to 10 ps above zero (``HOLD_SLACK_MARGIN``), because the repair sees
estimated wires and the routed ones can take a few picoseconds back. Sign-off checks
hold against zero. The resizer's default cap on hold buffers (20% of the instances) is
kept.

Hold is repaired once more on the routed wires, because the clock tree as routed reaches
the RAM macros later than the estimate had it. Without this step, the routings of the
job fetcher and the weight decoder on the one-engine RTL left RAM data pins 11.5 ps and
6.8 ps short of hold at BC. ``syn/route_hold.tcl`` runs on the routed unit between the
flow's routing and fill cell steps. It extracts the unit, reads the extracted parasitics
and repairs hold to the same 10 ps margin. When hold on the routed wires is below the
margin, the repair runs and the unit is routed a second time, and that routing must
leave the clock as the repair saw it. Every cell on a clock net is fixed while the new
buffers are legalized. Only the wires of the nets that a new buffer splits or that reach
a moved or resized cell are removed, and global routing gives guides to those nets
alone. The detailed router then starts on the wiring as loaded, routes the removed nets
first and keeps the others (its incremental mode).

The group queue block skips the flow's repair after global routing
(``SKIP_INCREMENTAL_REPAIR``), because on that block the global router of the installed
OpenROAD aborts inside that repair (GRT-0183, a heap underflow in its 3D maze routing)
at every thread count and placement density tried. Its hold is repaired in CTS and on
the routed wires. ``syn/report`` then checks that the global routing log shows no repair
and says in the sign-off that the config skipped it.

``make pnr-UNIT`` runs the repair, the second routing and the hold check after it as
three processes of their own. A router that has run in the same process routes every net
again, and the second routing, run beside the timer and the parasitics of the repair,
would need their memory on top of its own. The repair writes the unit with its new
buffers and the guides of the nets it touched, the second routing replaces the flow's
routing result with its own and keeps the first routing beside it, and the fill cell
step then takes the result as the flow's own. Extraction in turn rewrites the wires it
reads and drops the router's patch shapes (the final DEF of ``make pnr-wdec_queue`` has
8,465 RECT shapes, and had 376 when the fill cell step extracted the unit before writing
it), after which the router no longer recognizes the wiring it is meant to keep, so each
extraction runs in a further process on the unit's file and no layout is written by a
process that has extracted it. The router may still touch a kept net where it clears a
violation next to a new buffer, so the step compares the wiring of every clock net
before and after. ``syn/report --pnr`` prints the hold on the routed wires, after the
repair and after the second routing, and the clock nets changed with their change in
wire length. A unit whose second routing moves the clock shows it there, and the
sign-off check of hold at both corners catches what it costs. In the weight decoder's
layout on the one-engine RTL the second routing changed 0.18 um of wire on 16 of 362
clock nets.

Blocks of act, dma and wdec
---------------------------

The activation, DMA and weight decoder units are laid out hierarchically. Their largest
modules are blocks, laid out as units of their own from the same config and then placed
in their parent as macros.

.. list-table::
   :header-rows: 1

   * - block
     - in unit
     - instances
     - module
     - cells
   * - act_lane
     - act
     - 2
     - ``bnp_act_lane``
     - 24,739 after synthesis
   * - dma_wfeed
     - dma
     - 1
     - ``bnp_dma_wfeed``
     - 19,113 after synthesis
   * - dma_wrport
     - dma
     - 2
     - ``bnp_dma_wrport``
     - 12,937 after synthesis, and 6 RAM macros of 64 x 256
   * - wdec_unpack
     - wdec
     - 1
     - ``bnp_wdec_unpack``
     - 10,645 after synthesis
   * - wdec_queue
     - wdec
     - 2
     - ``bnp_wdec_queue``
     - 5,202 after synthesis, and 4 ``fakeregfile_64x64``

After its last stage, ``make pnr-BLOCK`` also writes the block's abstract with the
flow's ``generate_abstract`` step. It is a LEF view and a timing model for each of WC
and BC, taken from the routed block. ``make pnr-act``, ``make pnr-dma`` and
``make pnr-wdec`` place those abstracts as macros and route the rest of the unit
together with the wiring between the blocks. Every block must therefore be laid out
before its parent::

   make pnr-act_lane pnr-act
   make pnr-dma_wfeed pnr-dma_wrport pnr-dma
   make pnr-wdec_unpack pnr-wdec_queue pnr-wdec

The default ``PNR_UNITS`` of ``make pnr`` keeps that order. A parent run stops before
the flow starts, and names the block, when an abstract of one of its blocks is missing
or the block has no ``signoff.txt`` at least as new as its abstract. A block changed
after its parent has run needs the parent run again from synthesis, because the flow
does not track the abstracts as inputs.

In the parent's synthesis, ``syn/blocks.tcl`` turns every elaborated copy of a block
into one black box with the block's name, so the block's RTL never reaches the parent's
netlist. The frontend's own black-boxing cannot be used, because it refuses a module
with an interface port, and the write port has one. For the same reason the block models
stay out of ``ADDITIONAL_LIBS``, which only the fakeram and fakeregfile views fill, and
each corner reads only its own model of each block. The flow's ``BLOCKS`` mechanism is
not used, because it expects a config per block and a single typical-corner model, while
every run here comes from one config with two corners.

A block routes on M2 to M5, and its power grid (``syn/pdn_block.tcl``) comes up on M5
stripes. The parent's grid (``syn/pdn_parent.tcl``) runs M6 straps across the blocks and
connects them to those stripes. The flow's macro placer places the lanes of act with a
10 um halo, because with the 2 um halo of the RAM macros a lane sat 2 um below the die
edge where the row inputs come in, and the input and hold buffers of those inputs found
no free rows in that strip. That die is sized at 35% utilization with the blocks counted
at their full area.

The DMA unit's blocks are placed by hand (``syn/dma_macros.tcl``), because the flow's
macro placer put them in three corners of the die, one write port with its bottom edge
against the die edge, where global routing could not clear the congestion. That edge
carries 1,013 of the write port's 1,312 pins, among them most of its write data in and
its buffer data out to the feed, in a window 49 um wide. We stack the three blocks in
one column in the middle of the core: the completion write port at the bottom, mirrored
so that its bottom edge faces up, the feed above it and the state write port on top,
with 40 um channels between them and the rest of the core height split above and below.
The parent's cells and pins are placed by the flow around the column. A block sits on a
grid of 1.728 um in x and 2.16 um in y, which keeps its M4 and M5 pins on the parent's
tracks, and the rows stop 6 um from a block. The die is sized at 33% utilization with an
aspect ratio of 1.9, which leaves the column about 30 um from the top and bottom die
edges.

The write port's six RAMs are placed by hand (``syn/wrport_macros.tcl``), not by the
macro placer. A fakeram has all its pins on one short edge, with a signal on nearly
every M4 track, and inside a block only M5 passes over it. As the macro placer arranged
them, they left congestion over and between them that global routing could not clear. We
stack the RAMs in two columns of three against the left and right sides of the core,
with the pin edges facing the cells in the middle. The left column holds tile 0 of both
banks (data bits 0 to 255) and the right column tile 1 (bits 256 to 511), so the write
data and the read mux of a bit stay on one side. The two tiles of the strobes, which use
64 of their 256 bits, go at the top of the columns, one per side. The rows stop 8 um
short of a RAM (``MACRO_ROWS_HALO_X``), which leaves a strip clear of cells in front of
its pins where their wires can spread onto M3 and M5. The block's 1,312 pins are on the
top and bottom edges between the columns, one track apart (``syn/wrport_pins.tcl``). The
core must be at least three RAMs high, so the die of this block is sized at 60%
utilization with an aspect ratio (height to width) of 1.3.

``syn/report --pnr`` counts only a parent's own cells, each block instance as one, so
the cells of a whole unit are the parent's count plus each block's count once per
instance. It lists the blocks among the macros placed, and fails when the blocks placed
differ from those in the parent's netlist.

``act`` is routed on the abstracts of its two routed lanes. Its clock tree is balanced
to the lanes' own insertion delay, which the lane's timing model carries on its clock
pin, so the tree reaches a lane's clock pin earlier than the parent's own flops. The
paths between the parent and the lanes are timed through the lanes' models at both
corners. An abstract written before the block's clock tree would carry the clock pin of
every flop on its clock port (643 fF on the lane of the one-engine RTL), so only one
written after routing is fit for a parent's clock tree.

The DMA parent's register clock tree is built with a looser branch balance than the
default (``CTS_ARGS`` with ``-clustering_unbalance_ratio 0.95`` and
``-no_obstruction_aware``, which lets the tree place its buffers without regard to the
blocks and leaves them to the legalizer). The 512 registers that take ``m_axi_rdata``
sit in a dense bank by the R pins at the die edge, more sinks than the nearest ends of
the H-tree take under the default balance, so their clock arrived late and the hold
repair of their input paths could not close. The looser balance cuts the hold skew at BC
from 489 ps to 211 ps, as the flow's CTS step (``do-4_1_cts`` with
``SKIP_CTS_REPAIR_TIMING=1``) measured it on estimated wires, on one placement of the
RTL before the read share of Design review DR-26.

Every client ``req_ready`` of the DMA unit comes from registers only. A ready that
followed the memory-side reset within the cycle, so that no request was taken at the
reset's first edge, would run from the ``rst_n`` and ``axi_rst_n`` inputs through the
flush logic and the write port block to the client outputs. In the parent's placement on
the one-engine RTL that path took 1,161 ps against the 1,000 ps that the input and
output delays leave (``cpl_wr.req_ready`` 160.7 ps short at WC). A request taken at the
first edge is therefore answered as a bus error with the others from before the reset
(Besra-NPU interface, Memory-side reset).

Results
=======

Every unit of the first table was laid out by ``make pnr-UNIT`` at 2,500 ps on the
current RTL, with the ports timed against the clock at the unit's own flops. opbuf,
contain, state, mac, host_if, sched, cell, act_lane and act were laid out under the
earlier minimum port delays of 45 ps and -45 ps, and their figures come from
``make pnr-report-UNIT``, which timed each finished layout again against the current
constraints. A unit is routed when every net is routed with no router DRC violation.
The hold buffers are those the flow adds after synthesis, and for a unit routed twice
also those added on the routed wires (see Constraints and the port timing model). Two
or three units ran at a time, each with two or three threads.

.. list-table:: Layout at the proof size, ``make pnr-UNIT`` and ``make pnr-report-UNIT``
   :header-rows: 1
   :widths: 10 12 7 16 12 12 13 10 8

   * - unit
     - cells after synthesis, hold buffers
     - pins
     - status
     - setup WNS, WC / BC (ps)
     - hold WNS, WC / BC (ps)
     - area (um2), utilization
     - macros
     - detailed routing
   * - opbuf
     - 3,934, 51
     - 1,562
     - routed, every check met
     - +1,035.5 / +1,359.7
     - +50.8 / +17.2
     - 13,217, 36%
     - 8 of 64 x 256
     - 40 min, 10.1 GB
   * - contain
     - 11,744, 0
     - 219
     - routed, every check met
     - +846.3 / +944.7
     - +65.3 / +14.7
     - 1,553, 36%
     -
     - 22 min, 4.4 GB
   * - state
     - 11,589, 387
     - 2,253
     - routed, every check met
     - +792.2 / +1,279.0
     - +78.7 / +19.3
     - 9,530, 36%
     - 5 of 64 x 256
     - 37 min, 8.6 GB
   * - mac
     - 14,196, 4
     - 1,151
     - routed, every check met
     - +885.9 / +1,306.4
     - +43.8 / +17.7
     - 2,177, 37%
     -
     - 24 min, 5.4 GB
   * - host_if
     - 18,187, 0
     - 1,857
     - routed, every check met
     - +711.8 / +849.2
     - +68.2 / +15.2
     - 2,685, 38%
     -
     - 45 min, 6.8 GB
   * - sched
     - 25,944, 0
     - 9,262
     - routed, every check met
     - +333.3 / +684.5
     - +54.3 / +12.2
     - 3,563, 30%
     -
     - 120 min, 10.9 GB
   * - job_fetch
     - 23,901, 681 and 2 after routing
     - 2,359
     - routed, every check met
     - +1,008.6 / +1,372.1
     - +26.2 / +10.8
     - 10,153, 36%
     - 4 of 64 x 256
     - 41 min, 11.7 GB, and 30 min, 12.2 GB for the second routing
   * - cell
     - 34,744, 0
     - 1,018
     - routed, every check met
     - +680.5 / +1,198.5
     - +72.6 / +18.8
     - 4,324, 36%
     -
     - 55 min, 9.9 GB
   * - wdec_queue
     - 5,202, 23 and 6 after routing
     - 367
     - routed, every check met
     - +471.9 / +1,110.4
     - +90.8 / +1.8
     - 1,566, 37%
     - 4 fakeregfile_64x64 of 8.36 x 28.00 um
     - 11 min, 2.7 GB, and 7 min, 3.0 GB for the second routing
   * - wdec_unpack
     - 10,645, 0
     - 3,138
     - routed, every check met
     - +243.2 / +629.5
     - +96.3 / +24.4
     - 1,280, 21%
     -
     - 19 min, 5.4 GB
   * - act_lane
     - 24,739, 0
     - 156
     - routed, every check met
     - +354.4 / +1,065.9
     - +98.4 / +25.7
     - 2,926, 36%
     -
     - 29 min, 7.2 GB
   * - act
     - 6,437, 188
     - 1,028
     - routed, every check met
     - +796.2 / +1,304.4
     - +66.9 / +30.8
     - 19,210, 36%
     - 2 bnp_act_lane of 94.73 x 94.73 um
     - 49 min, 13.3 GB
   * - dma_wfeed
     - 19,113, 0
     - 1,744
     - routed, every check met
     - +723.3 / +1,214.7
     - +76.7 / +24.1
     - 2,805, 38%
     -
     - 21 min, 8.7 GB
   * - dma_wrport
     - 12,937, 77
     - 1,312
     - routed, every check met
     - +803.2 / +1,263.6
     - +60.4 / +17.1
     - 11,284, 61%
     - 6 of 64 x 256
     - 22 min, 6.7 GB

job_fetch, wdec_unpack, wdec_queue, dma_wfeed and dma_wrport were laid out directly
under the current constraints. Of the units in the table, only job_fetch and wdec_queue
had hold below the margin on their routed wires, and both were laid out with the repair
and the second routing in processes of their own. The others were laid out under the
repair's earlier form, which ran in the fill cell step and, on a unit whose routed hold
met the margin, only measured it and left the layout as it was.

Neither parent is signed off. The weight decoder's parent (``make pnr-wdec``) stopped in
global routing with overflow, mostly on M6 and M5 over and beside its blocks, in two
attempts: 10,851 gcell overflows with the macro placer's own spacing at a 2 um halo, and
3,169 with a 10 um halo, which spread the RAMs and blocks apart by 20 um channels but
left the unpack block against the die edge. Its RAMs and blocks are now placed by hand
(``syn/wdec_macros.tcl``), with the unpack block in the middle and each RAM or block
beside the edge of the unpack block that carries its pins. With that placement the
flow's steps through global routing (the ``5_1_grt`` target of the flow, run with the
config of ``make pnr-wdec``) end with no overflow on any layer and 613,430 um of global
wire, against 1,067,859 um with the 10 um halo alone. The timing on the global routes at
the end of that step still misses setup at WC by 234 ps (8 endpoints) at the second
group queue's push inputs. The worst path runs from the step kill tag at the unit's
inputs through the unpack block's stop-to-push logic (505 ps in its timing model) into
the queue's push input (848.6 ps of setup in its model), so two blocks' combinational
depths meet in one cycle, and CTS had the unit 353 ps short under the 10 um halo alone.
Detailed routing and sign-off have not run on it, so the unit stays a miss, listed as a
known issue. The DMA parent (``make pnr-dma``) routed every net with no router DRC
violation in 67 minutes at 22.0 GB with four threads and left hold at +6.0 ps on the
routed wires, below the 10 ps margin. Its second routing then ran in the fill cell step
beside the repair's timer and parasitics, and ran out of memory at 24.3 GB. The second
routing now runs in a process of its own, which has not yet run on the DMA unit. ``make
pnr`` has never run as one.

The extracted parasitics must be read once for each corner (``read_spef -corner``). Read
once for both, they give the second corner wrong cell delays. On the routed weight
decoder a single read gives the worst hold path at BC (a beat register through a hold
buffer to a bias RAM's ``wd_in``) +2.0 ps where its own read gives +5.2 ps, with every
cell delay about 3% smaller and the same wire delays, and with the corners defined in
the other order BC agrees and WC is off. ``syn/report --pnr`` reads per corner, so the
table's figures are per corner. The flow's own final report reads once, so its BC
figures are not used. The hold repair on the routed wires reads per corner as well.

Weight decoder from blocks
--------------------------

The two-engine decoder maps to 48,996 cells at the proof size when it is synthesized
flat (the synthesis step of ``make pnr-wdec`` before the blocks were cut), above the
40,000 cells that the flow routes as one block. Its own logic outside any submodule is
about half of that (the weight beat store and window of four 512-bit slots, the bias
read-ahead and the port registers), so only the unpack stage and the two group queues
are cut out as blocks, and the parent keeps 33,771 cells after synthesis with the
blocks cut (the synthesis step of ``make pnr-wdec``). The request issuers and the step
queue cannot be blocks, because their instances differ in parameters or take a type
parameter. Moving the beat store into a module of its own would take the parent to
about 18,000 cells.

The parent places 4 RAMs of 256 x 256, 2 of 64 x 256, the unpack block and the two
queue blocks on a die of 320 um a side, and CTS adds about 2,500 hold buffers. Its
RAMs and blocks are placed by hand (see Results).
