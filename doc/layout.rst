Layouts
=======

Each unit of the instance is laid out on its own with the stock
OpenROAD-flow-scripts on ASAP7, at 400 MHz (2,500 ps), with the slow (WC) and
fast (BC) corners. ``make pnr-<unit>`` synthesizes the unit alone into a
netlist for the layout, lays it out under ``build/pnr/<unit>`` and runs the
report check ``syn/pnr/check_reports.py``. ``make pnr`` lays out every unit
in turn and names those that fail at the end, and ``make equiv-<unit>`` (all
of them: ``make equiv``) proves the routed netlist equal to the unit's RTL,
where an undecided proof fails.

Configuration
-------------

One configuration, ``syn/pnr/config.mk``, serves every unit. It takes the
unit's name as ``DESIGN_NAME`` from the make call and the unit's settings
from its row of ``syn/pnr/units.mk``: the file list, the instance path in
``rpk_top`` (which selects the unit's lines of the keep list for
synthesis), the core utilization, the aspect ratio, the placement density,
the macros and further settings. The RAM units take the platform's
``fakeram7_2048x39`` macros. A unit with more ports than a die of its cells
has pin positions for (the multiplier's stores and final stage, and the
parts of the field register file) has a low utilization, so that its die is
set by its pins, and ``dense_pins``, which puts the pins on every track of
the pin layers. The transfer stage of the field register file also has
``pins_on_four_layers``, which adds M6 and M7 to the pin layers M4 and M5,
and keeps a fifth of the slew and capacitance limits in hand in the
repairs before routing (``SLEW_MARGIN`` and ``CAP_MARGIN``).

One constraint file, ``syn/pnr/constraint.sdc``, serves every unit and its
synthesis. It gives the 2,500 ps clock on ``clk`` where the unit has one, and
one port budget for all units: every input and output but the clock has a
maximum delay of 500 ps and a minimum delay of 50 ps, against a virtual
clock ``clk_port``. A port of a unit meets a register of a neighbouring unit
whose clock arrives through the instance's tree, as late as at the unit's
own registers, so the virtual clock's source latency stands for that tree.
After the floorplan the layout keeps this latency equal to the arrival of
the unit's tree at its registers, the earliest arrival over both corners as
the early latency and the last early arrival as the late one. Timed against
the ideal clock instead, the minimum input delay of 50 ps met registers that
the tree reached over 400 ps later in the earlier layout of the whole
multiplier, which then took 24,158 hold buffers.

The flow's timing-driven placement and its repairs after placement, the
clock tree and global routing stay on in every layout.

Each step is redone only when what it reads has changed: synthesis when the
unit's row, the RTL of its file list, the constraints or the synthesis script
change, and the layout when the netlist, the row, the configuration, the
constraints or the layout's scripts change. Synthesis replaces the netlist only
when the new one differs, so a change of the RTL lays out again only the units
whose netlist it changes. To lay out a unit again on the same inputs, its
``build/pnr/<unit>.done`` is removed.

A row may be named otherwise than its module. It then names the module and
the module's parameters, which synthesis and the equivalence reference both
take, and synthesis first elaborates ``rpk_top`` and fails unless the module
with these parameters has exactly the logic of the instance that the row's
instance path names.

Units
-----

The units are the modules instantiated in ``rpk_top``, in ``rpk_arith``, in
``rpk_ecc`` and in the multiplier ``rpk_mm``, each laid out as a module of
the RTL with no wrapper added. Where a group of the instance is several
sibling instances without a module of its own, each module is laid out
separately: the register slave and the ring scheduler, the descriptor fetch
and the completion writer, the ECC sequencer, its microcode and the curve
table, and the fault monitor and the entropy interface. The job controller
holds its release gate and watchdog, and the modular arithmetic its constant
unit, so each is one layout. A unit instantiated more than once (a lane and a
store of the multiplier, the arithmetic route, a lane and a capture stage of
the field register file) is laid out once.

The field register file, ``rpk_ecc_frf``, is laid out as one block, so that
the file bus between its store and the lanes, transfer and load stages that
read it stays inside the layout. Synthesized as for its layout, its full
size of 32 registers has 285,841 cells and 16 registers still have 161,401,
both past the 150,000 cells that one layout is given, so the block is laid
out at 8 registers with a register index of 3 bits (104,276 cells). The size
is set for the layout alone by its file list ``syn/pnr/rpk_ecc_frf.f``,
whose first source ``rpk_ecc_frf_size.vh`` redefines ``RPK_FRF_REGS`` and
``RPK_FRF_RW`` after ``rpk_defs.vh``. The RTL is not changed, and the
equivalence check reads the same list. Every index then names a register, so
no read falls past the end of the file. The lane, the transfer and load
stages and the capture stage are also laid out alone at the full size, as
parts of the block. The full 32 registers have not been laid out as one
block. The ECC complex ``rpk_ecc`` holds the field register file, so it is
not laid out as one.

The DMA's command multiplexer ``rpk_dma_cmd_mux`` has two instances in
``rpk_top`` with different widths, the read commands' (``u_rd_mux``, 80 bits)
and the write commands' (``u_wr_mux``, 228 bits). Each has a row of its own,
``rpk_dma_rd_mux`` and ``rpk_dma_wr_mux``, which names the module and
its ``WIDTH``.

The multiplier's top ``rpk_mm`` is laid out over its units (``make
pnr-rpk_mm``). Each unit's layout gives an abstract, the flow's LEF view of
its die and pins with its timing models at WC and BC (``make
pnr-abstract-<unit>``, run only on a layout that passes the report check).
The top is synthesized with the units as boxes, timed by their WC models, and
its 21 unit instances (the controller, nine stores, eight lanes, the
accumulator, the quotient datapath and the final stage) are macros, placed
by ``syn/pnr/rpk_mm_macros.tcl``. The top has a power grid of its own
(``syn/pnr/rpk_mm_pdn.tcl``). The paths between the units are timed in the
layout at both corners through the models.
``make pnr-rpk_mm`` first brings every unit's layout and abstract up to
date, so after a change of the multiplier's RTL the same command lays out
again exactly the units whose netlist changed, and then the top.

Not laid out: the tops ``rpk_top``, ``rpk_arith`` and ``rpk_ecc`` with their
units as macros.

Targets
-------

The report check fails a layout on a missing report, section or figure, and
on any of:

- a net left unrouted, or a router DRC violation;
- negative setup or hold slack at WC or BC;
- an input (other than the clock) or output without both a minimum and a
  maximum delay against a virtual clock that has a source latency, in the
  routed constraints (``6_final.sdc``);
- a slew, capacitance or fan-out violation.

Results
-------

===================== ============================================== ================= ============== =========== ============= ============ ============ ========== ======== ===== ===========
Unit                  Part                                           Cells (synthesis) Cells (layout) Area (um^2) Setup WC (ps) Hold WC (ps) Hold BC (ps) Violations Run time Check Equivalence
===================== ============================================== ================= ============== =========== ============= ============ ============ ========== ======== ===== ===========
``rpk_mm_ctrl``       multiplier: controller                         7,003             7,614          830         774.2         29.6         31.1         0          1.0 min  pass  proved
``rpk_mm_store``      multiplier: store (one of nine)                16,758            29,133         3,351       1,398.6       8.0          22.5         0          2.6 min  pass  proved
``rpk_mm_lane``       multiplier: lane (one of eight)                10,297            11,760         1,536       190.1         44.6         30.2         0          1.4 min  pass  proved
``rpk_mm_accum``      multiplier: accumulator                        35,394            42,060         5,935       825.0         20.9         28.7         0          2.9 min  pass  proved
``rpk_mm_quot``       multiplier: quotient datapath                  62,495            70,236         9,398       242.3         49.5         22.2         0          4.3 min  pass  proved
``rpk_mm_fin``        multiplier: final stage                        72,621            98,119         12,359      276.9         33.5         11.3         0          5.7 min  pass  proved
``rpk_regs``          register slave                                 9,673             11,588         1,394       645.1         32.6         37.0         0          0.7 min  pass  proved
``rpk_ring_sched``    ring scheduler                                 69                127            11          1,008.5       65.9         50.2         0          0.3 min  pass  proved
``rpk_desc``          descriptor fetch                               4,565             6,269          718         294.6         30.3         36.4         0          0.4 min  pass  proved
``rpk_cpl``           completion writer                              348               352            31          1,390.5       64.3         39.9         0          0.1 min  pass  proved
``rpk_job_ctrl``      job controller, with release gate and watchdog 21,182            22,761         2,743       90.7          16.2         33.6         0          0.6 min  pass  proved
``rpk_dma``           DMA                                            67,740            66,180         8,063       830.1         35.8         20.8         0          1.3 min  pass  proved
``rpk_opmem``         operand memory, 4 RAM macros                   2,699             7,638          14,108      804.5         63.8         27.3         0          0.4 min  pass  proved
``rpk_keystore``      key store, 4 RAM macros                        4,959             8,724          14,360      930.2         34.3         26.3         0          0.4 min  pass  proved
``rpk_validator``     validator                                      539               815            81          746.1         42.0         36.4         0          0.4 min  pass  proved
``rpk_cmd_mux``       command multiplexer                            73                433            34          1,212.5       180.7        137.1        0          0.4 min  pass  proved
``rpk_dma_rd_mux``    DMA command multiplexer, reads (80 bits)       91                417            31          1,239.0       71.7         62.9         0          0.3 min  pass  proved
``rpk_dma_wr_mux``    DMA command multiplexer, writes (228 bits)     241               1,066          83          1,189.9       75.2         63.2         0          0.5 min  pass  proved
``rpk_arith_route``   arithmetic route (one of two)                  2,234             2,411          248         550.7         44.6         37.0         0          0.2 min  pass  proved
``rpk_modarith``      modular arithmetic, with the constant unit     128,459           147,711        20,728      597.3         43.3         23.9         0          2.7 min  pass  proved
``rpk_expseq``        exponentiation sequencer                       8,243             8,902          1,096       756.7         12.1         30.7         0          0.3 min  pass  proved
``rpk_eccseq``        ECC sequencer                                  9,894             10,129         1,155       879.1         19.3         33.8         0          0.3 min  pass  proved
``rpk_ecc_ucode``     ECC microcode                                  2,545             2,858          263         324.8         226.2        160.3        0          0.2 min  pass  proved
``rpk_ecc_curves``    curve table                                    2,527             3,093          313         525.4         45.9         62.5         0          0.4 min  pass  proved
``rpk_ecc_frf``       field register file, 8 registers, one block    104,276           123,766        16,162      453.1         50.3         16.1         0          5.4 min  pass  proved
``rpk_ecc_frf_lane``  field register file: lane (one of two)         46,392            108,705        10,541      181.7         57.8         34.4         0          7.1 min  pass  proved
``rpk_ecc_frf_xfer``  field register file: transfer                  14,089            53,898         4,851       559.8         40.9         13.3         0          2.0 min  pass  proved
``rpk_ecc_frf_load``  field register file: load                      14,732            55,761         4,577       540.5         66.4         43.1         0          4.0 min  pass  proved
``rpk_ecc_frf_cap``   field register file: capture (one of two)      1,021             2,264          187         1,131.7       71.8         38.4         0          0.2 min  pass  proved
``rpk_fault_mon``     fault monitor                                  112               172            18          1,251.7       78.9         49.7         0          0.1 min  pass  proved
``rpk_entropy``       entropy interface                              7,785             8,788          1,222       1,166.1       31.4         43.3         0          0.9 min  pass  proved
===================== ============================================== ================= ============== =========== ============= ============ ============ ========== ======== ===== ===========

The rows of the completion writer, the job controller and the DMA, whose
netlists changed with the engine abort's record and bank fixes, were laid out
again on commit 52f84f3, whose RTL is the landed RTL. ``make pnr`` on that
commit synthesized every unit again and found the other 28 netlists the same
as those of its run on commit 2e36cc1, which laid out every unit with the
figures of the rows above, run times aside. ``make pnr-check`` passed all 31 rows and
``make equiv`` proved all 31 routed netlists equal to the landed RTL. The
job controller's own synthesis for its layout reports -143.4 ps, on a path
from its address block register to the output ``rdc_valid`` against the port
budget, which the layout meets at +90.7 ps. Only ``make synth`` fails on a
negative slack.

Cells are the standard cells of the synthesized netlist and of the routed
layout, taps and buffers included and fill left out; the area counts cells
and macros. Setup slack is given at WC, where it is worst, and hold slack at
both corners. Setup at BC is checked as well and is over 800 ps in every
unit. Violations sum the router DRC violations and the slew, capacitance and
fan-out violations. The run time
is the sum of the flow's steps, on four cores of a machine shared with
other jobs (two for ``rpk_ecc_frf``, three for the three rows laid out on
commit 52f84f3), without synthesis. Every figure of a row was measured by
``make pnr-<unit>``, and the equivalence by ``make equiv-<unit>``. The
multiplier's six units and its top with them as boxes, each synthesized
alone with the same constraints, were proved equal to their RTL (``make
equiv-units-rpk_mm``, all seven proved) before the multiplier's operand
copies, and again on the landed RTL (commit e3e9a80).

The multiplier's store and final stage were laid out again (``make
pnr-<unit>``) on two cores for the abstracts of its top, and gave the
figures of their rows, and ``make equiv-<unit>`` again proved them. The
command multiplexers' rows were laid out on
two cores. Writing the abstract and the two timing models of a unit
(``make pnr-abstract-<unit>``) took from 1 minute (the controller) to 6
minutes (the quotient datapath).

Notes
-----

Several units have far more port bits than a die of their cells has pin
positions: the multiplier's store (8,527) and final stage (13,219), and the
parts of the field register file laid out alone (a lane 27,693, the
transfer stage 25,797 and the load stage 24,862). Their dies are set by the
pins, at the utilizations of ``syn/pnr/units.mk``, so their cells spread
over the die with long wires to the pins, and the layout's cell count grows
by the buffers of these wires and their hold repair. The transfer stage
left one or two slew violations (up to 412 ps against the limit of 320 ps)
on wires of about 120 um in a die with its pins on M4 and M5, also with a
fifth of the slew and capacitance limits kept in hand by the repairs. With
its pins on M4 to M7 and the smaller die that they allow it met every
target.

The port clock follows the tree at both corners with one latency: the
earliest arrival, at BC, is its early latency and the arrival at WC its
late one. A hold check at a port therefore meets the WC arrival against a
BC launch, and a port path needs about the spread of the tree between the
corners in delay. On the units of the table that spread is up to 220 ps,
and the hold repair of each layout adds from a few hundred buffers (the
multiplier's store 263, its quotient datapath 214) to a few thousand (the
modular arithmetic 2,008, a field register file lane 10,319), against the
24,158 that the whole multiplier took with its ports on the ideal clock.

The field register file's store is not laid out alone. Its 32,324 ports
(the whole file as an output bus and every write port as inputs) each asked
for the spread of its tree between the corners in delay. Its hold repair
stopped at its buffer limit in each of three runs, and the best of them
missed hold by 139.7 ps at WC and 106.6 ps at BC. In the layout of the
whole block the file bus has no ports, and the hold repair of
``rpk_ecc_frf`` added 1,806 buffers.

Misses
------

The multiplier's top (``make pnr-rpk_mm``) is not yet laid out to the
end. The command brought the six units and their abstracts up to date,
synthesized the top (89,422 cells besides the 21 units), and ``make
equiv-syn-rpk_mm`` proved that netlist equal to the RTL with the units as
boxes. The die is 682 um a side at 50% utilization. Global placement, on two
cores of a loaded machine, ran for 63 minutes and was stopped for time
before the clock tree. Its estimate of the worst setup slack at WC lay
between -1,830 and -2,050 ps in its later iterations, and its estimate of
the routes stayed far over what fits: 25 to 28 m of wire, with the fullest
5% of the routing tiles asking for 2.5 to 8 times their capacity. The units
take the whole of M1 to M7 over their dies, and the top joins them by
buses of their full width: each of the nine stores gives its 4,096 bits of
words to the top's operand selection, and four of them take 4,096 bits of
write data. The flow's macro placer had placed none of the units after ten
minutes, so they are placed by ``syn/pnr/rpk_mm_macros.tcl``: the stores in a
column on each side, each beside its next store, and the datapath between.
Routing over the units on M8 and M9, a larger die, or unit pins placed
towards their neighbours may relieve the routes. Selecting the operand words
inside the store, so that only the words in use leave it, would remove most
of these wires.

Timed with the units' WC models and no wires (a run of the static timing
analyzer on the netlist of ``make pnr-syn-rpk_mm``), the top meets setup by
only 37.7 ps. Three kinds of path cross the logic of two units within one
cycle, and each unit was laid out with 500 ps outside it at every port, so
these paths keep almost nothing for the wires between the units:

=============================================== =========== ===============
Path                                            No wires    First placement
=============================================== =========== ===============
``cmd_m`` through controller to quotient        37.7 ps     -578.2 ps
pipeline through accumulator to final stage     154.8 ps    -599.8 ps
pipeline through accumulator to top's carries   255.8 ps    -1,402.2 ps
=============================================== =========== ===============

The first runs from the input ``cmd_m`` through the controller's
combinational ``start_valid`` (1,234.5 ps) into the quotient datapath, whose
setup time there is 545.8 ps after its own tree of 177.2 ps. The second runs
from the top's pipeline registers through the accumulator's combinational
``res_sum`` and ``res_carry`` (about 650 ps) into the final stage's
``chunk_sum`` and ``chunk_carry``, whose setup time is 1,343 ps. The third
runs through the accumulator's ``acc_sum`` (682 ps) and a carry chain of
the top into ``acc_carry_reg`` and ``acc_sum_reg``. The last column is the
analyzer on the placement before timing-driven placement, after the repair
of slew and capacitance. A register at the controller's ``start_valid`` and
at the accumulator's outputs, or a larger share of the port budget at these
ports, is needed before the top can meet setup.

The units keep their own power grids. Their grids have their pins on M6,
under the units' own wiring on M7, which the platform's grid for layouts
with blocks cannot reach, so the top's grid (``syn/pnr/rpk_mm_pdn.tcl``)
serves its own cells and leaves the units' supply pins unconnected. Units
routed up to M6 would leave M7 to the top's grid.
