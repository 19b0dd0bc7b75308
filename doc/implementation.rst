.. ==========================================================================
.. implementation.rst : synthesis, timing and layout results
.. ==========================================================================

=====================================
Lobby-VDEC Implementation
=====================================

1 Flow
======

The decoder is synthesized for ASAP7 at the slow corner (SS, 0.63 V, 100 C)
with the RVT cell libraries and one clock of 2.35 ns (425 MHz). Every block is
synthesized by one script with one constraint file, ``syn/lv_vdec.sdc``, and
register polarity is kept so that the netlist can be proved equal to the RTL.
The full build is synthesized whole by ``make synth``. Each unit of the full
build is synthesized on its own by ``make synth-unit-NAME`` (all of them by
``make synth-units``), at the full-build parameter values. Layout runs the
stock OpenROAD-flow-scripts flow on one unit at a time (``make pnr``) with the
settings of ``syn/config.mk``. The tools that run each step are listed in
``tools/README.rst``.

Synthesis times the netlist with ideal clocks and wires estimated from the
area, before any buffering or sizing by placement. Its slack is therefore
pessimistic. Synthesis also gives an estimate of the slack after layout
(wires, clock tree and port buffers), which is listed beside it. A path is
taken as failing when the netlist slack is negative.

2 Constraints
=============

The constraint file names no port, so the full build and every unit read the
same file. Its values are given in the table below.

.. table:: Clock and port constraints

   ============================ ============ ===================================
   Constraint                   Value        Reason
   ============================ ============ ===================================
   Clock ``clk`` period         2350 ps      425 MHz target
   Input delay, maximum         705 ps       30% of the period for the driver
   Input delay, minimum         50 ps        fastest outside clock-to-output
   Output delay, maximum        705 ps       30% of the period for the receiver
   Output delay, minimum        50 ps        fastest outside clock-to-output
   False and multicycle paths   none
   ============================ ============ ===================================

Every input and output port, ``rst_n`` included, takes these delays. The 30%
budgets hold at the chip boundary. At a unit boundary inside the decoder the
far side is another unit, which may spend more or less of the period, so a
failing port path of a unit is a case for the two units together (section 5).

3 RAM Macros
============

The RAM wrappers ``lv_ram_tp`` and ``lv_ram_sp`` hold a plain array in
simulation. When ``LV_RAM_MACROS`` is defined, which the synthesis script does,
an array of more than 4,096 bits is built as a grid of ASAP7 macros. Arrays
of 4,096 bits or fewer stay flops. The macro is chosen by depth as shown in
the table below. The width is split into columns of the macro width, with the
top column padded, and the depth into rows of the macro depth. Row enables
come from the upper address bits, and a row register, loaded on each read,
selects the output row. A row that is not read keeps its output, so the read
data holds between reads as the array does.

.. table:: Macro choice

   =============== ============== ===================== ============
   Wrapper         Depth          Macro                 Area (um2)
   =============== ============== ===================== ============
   ``lv_ram_tp``   up to 32       fakeregfile_32x46     82.4
   ``lv_ram_tp``   33 to 64       fakeregfile_64x64     229.3
   ``lv_ram_tp``   over 64        fakeregfile_128x64    275.2
   ``lv_ram_sp``   up to 128      fakeram7_128x64       344.0
   ``lv_ram_sp``   over 128       fakeram7_256x32       344.0
   =============== ============== ===================== ============

The platform gives Liberty and LEF views only. Simulation models of these five
macros are in ``syn/models``. A register-file read of the word written on the
same edge returns the old word, and a one-port write leaves the read data as
it was, which is the behaviour of the wrappers. ``make synth-ram`` runs
``syn/check/tb_ram_map.sv`` in the simulator with the macros on. It compares
seven wrapper geometries (the 1024 x 480 deblocking line, padded columns,
several rows, a flop array and two one-port cases) against a plain array
under random reads and writes, same-address pairs included. The check was run
and passed. A model changed to return the new word on a same-address read
made it fail with 1,012 mismatches.

Every wrapper in the design is ``lv_ram_tp``. Arrays written outside the
wrappers are built from flops whatever their size, and several such arrays of
up to 2,560 bits are in ``lv_deblock``.

4 Synthesis Results
===================

Each unit was measured by ``make synth-unit-NAME`` with the full-build
parameters (480 MBs wide, four entropy decoders, two engines). Each run read
the working tree when it started, while unit files were still being changed,
so the table gives the last commit before the run. The area is that of the
cells and macros. The estimate is the slack that synthesis expects after
layout. TNS is the sum of the negative netlist slacks and is given where the
log lists it.

.. table:: Synthesis at the slow corner, 2350 ps

   ================ ========= ========= ========= ====== ========= ========= ========== ========
   Unit             Cells     Registers Area      Macros Slack     Estimate  TNS        Commit
                                        (um2)            (ps)      (ps)      (ps)
   ================ ========= ========= ========= ====== ========= ========= ========== ========
   lv_ed            121,370   23,814    23,572    30     -263.5    +16                  5c3ac32
   lv_cabac         40,435    7,166     9,685     16     -115.7    +60       -8,553     7368ade
   lv_cavlc         35,818    8,138     7,346     8      -111.4    +60       -2,168     6f6581a
   lv_engine        444,880   77,009    101,504   151    -268.8    +40                  5c3ac32
   lv_inter         45,568    10,024    6,571     0      +389.8    +210      0          88a022e
   lv_intra         24,663    3,996     8,853     20     +11.4     +6        0          88a022e
   lv_iqit          72,975    14,091    10,354    0      -155.0    +51       -2,557     88a022e
   lv_deblock       161,479   19,530    44,215    84     -156.6    +6        -67,519    4b3e64f
   lv_ref_fetch     66,698    13,438    14,248    18     -296.1    +14       -53,039    366a4c0
   lv_mvd           14,252    3,035     5,316     12     +35.9     +17       0          0c19b18
   lv_rec_rd        31,201    4,735     6,314     8      -214.5    +1        -6,548     0c19b18
   lv_writeback     23,197    5,916     3,381     0      -170.5    +58       -1,012     88a022e
   lv_sched         44,000    8,186     9,602     19     -231.3    +4        -2,553     bbefe3a
   lv_regs          36,218    8,145     5,100     0      -117.1    +67       -625       0858664
   lv_axi_fabric    6,731     1,478     998       0      +131.2    +81       0          0858664
   ================ ========= ========= ========= ====== ========= ========= ========== ========

Eleven of the fifteen units miss the clock in the netlist timing, by up to 296
ps. Synthesis expects every unit to meet it after layout, by 1 ps to 210 ps.
The first layout run (section 6) supports the estimate for ``lv_cavlc`` at 120
MBs, whose netlist slack of -38 ps became +40 ps at the slow corner after
global routing. The figures of the other units are not confirmed by layout, so
the paths of section 5 are to be fixed in the RTL.

The full build (``lv_vdec_full``) was synthesized whole by ``make synth``,
with two threads, at commit 9b6affe. The run took 75 minutes on a machine
whose load stood between 20 and 70. Its results are given in the table below.

.. table:: Full build at the slow corner, 2350 ps (make synth)

   ========================= ==================================================
   Item                      Result
   ========================= ==================================================
   Cells                     1,470,977
   Registers                 267,753
   Area                      314,290 um2
   Macros                    441 (382 of 128 x 64, 14 of 64 x 64, 45 of 32 x 46)
   Netlist slack             -864.6 ps
   Estimate after layout     -159 ps
   ========================= ==================================================

The worst 20 endpoints all lie on the context loop of ``lv_cabac`` (section 5)
in the four entropy decoders. The same path shows -115.7 ps in the unit run,
although the CABAC files did not change in between but for a lint waiver. The
wire loads of synthesis are estimated from the area of the block, which is 32
times larger in the full build, which is the likely cause. It was not
investigated further. Unlike the units, the full build misses the
clock by 159 ps even in the estimate after layout.

The ``lv_cavlc`` netlist of the table was proved equal to its RTL by
``tools/lv_equiv.sh``, which has no make target. The proof lets registers be
moved or merged, takes each start state of the netlist as one of the RTL,
compares the eight macros at their pins, and holds for any value that an
unknown in the RTL takes. It took about four minutes. No other netlist was
checked.

5 Failing Paths
===============

The worst paths of each failing unit are listed in the table below, grouped
by start and end register. Register names are those of the netlist, with
bit indexes left out. A path from a port starts at the 705 ps input delay of
section 2. Paths in ``lv_ed`` and ``lv_engine`` are those of their units
(``lv_rec_wr`` and ``lv_cabac`` in the entropy decoder, ``lv_rec_rd`` and
``lv_ref_fetch`` in the engine) and are listed there.

.. table:: Failing paths at the slow corner

   ============= ================================== ================================== ======= ==============================================
   Unit          Start                              End                                Slack   Register stage
                                                                                       (ps)
   ============= ================================== ================================== ======= ==============================================
   lv_rec_wr     port ``ring_release_pos``          ``room_beats_reg``                 -263.5  Register the release position at the input,
                                                                                               then subtract and compare (the count already
                                                                                               lags one cycle)
   lv_cabac      ``u_ctx.rd_bank_reg``              ``u_ctx.g_bank.u_ram`` read data   -115.7  Loop: bank select, bin decode, next context
                                                                                               index, 256-word flop read. Read both
                                                                                               successor contexts ahead, so the bin only
                                                                                               picks one of two registered states
   lv_cabac      ``u_mb.mb_x_reg``                  ``forward_reg``                    -61.4   Register the forward compare of the next
                                                                                               context index
   lv_cabac      ``u_ctx.qp_reg``                   ``u_ctx.g_bank.u_ram`` words       -32.0   Register the product of the initial state
                                                                                               (m times QP) before the clip and write
   lv_cavlc      port ``bw_bits``                   ``u_resid.level_wr_code``,         -111.4  Window to level code, coefficient count and
                                                    ``count_reg``, ``err_found_reg``,          error state in one cycle: register the
                                                    ``state_reg``                              decoded code word, then apply it
   lv_iqit       port ``s_coef_cat``                ``u_dequant.s1_scale_reg``         -155.0  Register the coefficient category at the
                                                                                               dequantizer input, before the scale lookup
   lv_ref_fetch  ``u_queue.rd_ptr_reg``             ``u_queue.count_reg``,             -296.1  Queue head, pending lookup, read enable, pop:
                                                    ``slot_refs_reg``                  -147.7  put a register slice after the queue so the
                                                                                               head slot and its pending bit come from flops
   lv_ref_fetch  port ``ref_base``                  ``iter_row_addr_reg``              -249.3  Register the entry base before the three-input
                                                                                               row address add
   lv_rec_rd     port ``ring_size_log2``            ``u_ring.ar_addr_reg``             -214.5  Register the ring mask made from the size
   lv_rec_rd     port ``ring_ack_pos``              ``u_ring.fetch_pos_reg``,          -204.5  Register the acknowledged position before the
                                                    ``u_ring.ar_addr_reg``                     room compare
   lv_rec_rd     ``next_block_reg``                 ``consumed_pos_reg``,              -88.6   Split the end-of-picture position sum from the
                                                    ``next_block_reg``                         block step
   lv_writeback  port ``s_tile_row``                ``a_row_offset_reg``,              -170.5  Register the tile row before the multiply by
                                                    ``a_offset_reg``                           the header pitch
   lv_writeback  port ``s_start_width_mbs``         ``u_layout.header_units_reg``      -78.4   Register the picture size before the layout
                                                                                               multiply
   lv_sched      port ``wd_limit``                  ``u_admit.part_high_reg``,         -231.3  Register the watchdog limit before the two
                                                    ``u_admit.part_low_reg``                   16 x 18 multiplies
   lv_sched      ``u_admit.ctx_reg``                ``u_admit.desc_addr_reg``          -199.4  Register the selected descriptor base, then
                                                                                               add the index offset
   lv_regs       port ``perf_bins``                 ``perf_bins_reg``                  -117.1  Register the increment before the 64-bit add
   lv_regs       port ``perf_ref_beats``            ``perf_ref_bytes_reg``             -105.5  Register the increment before the 64-bit add
   lv_deblock    ``s2_samples_reg``                 ``cur_luma_reg``,                  -156.6  Filter and indexed write-back of the 320-byte
                                                    ``cur_chroma_reg``,                        block in one cycle: register the filtered
                                                    ``left_chroma_reg``                        samples and positions, write back in a third
                                                                                               stage and forward them to a read of the same
                                                                                               position
   lv_deblock    ``op_reg``                         ``s1_strength_reg``                -105.2  Register the edge operation decode before the
                                                                                               strength compare
   ============= ================================== ================================== ======= ==============================================

Most failing paths start at a unit port. In the full build such a port is
driven by another unit. Where the driver sends a register output straight,
the path has more time than the input delay leaves, and where the driver adds
logic after its register, the two delays add up. A register at the receiving
input removes the case in either build.

6 Layout
========

``make pnr`` synthesizes one unit with the script and constraints of section
1, runs the stock flow from floorplan to the final report, and then checks
the reports with ``syn/pnr_check.sh``. The check passes only if every net has
wires, the router reports no DRC violation, and setup and hold slack are not
negative at both the WC (SS, 0.63 V, 100 C) and the BC (FF, 0.77 V, 25 C)
corner. A flow hook (``syn/pnr_report.tcl``) writes the slack of each corner
and the count of unrouted nets after the final report. The macros have one
Liberty view, which serves at both corners.

The first run was of ``lv_cavlc`` at ``MAX_WIDTH_MBS`` = 120 (the default of
``make pnr``) at commit ec595a8, with one core for the flow. Its results are
given in the table below. The layout did not pass.

.. table:: Layout of lv_cavlc, MAX_WIDTH_MBS = 120 (make pnr)

   ========================================= ====================================
   Item                                      Result
   ========================================= ====================================
   Cells after synthesis                     34,231, of which 9 fakeregfile_128x64
   Netlist slack after synthesis             -38.1 ps (estimate +10 ps)
   Core utilization                          45% set, 48% after global route
   Setup slack after clock tree              +3.4 ps
   Hold buffers inserted                     406 after clock tree, 511 after
                                             global route
   Slack after global route, WC              setup +40.0 ps, hold +69.1 ps
   Slack after global route, BC              setup +494.4 ps, hold +14.3 ps
   Antenna violations after global route     0
   Detailed route                            stopped after 5 rounds with 738
                                             DRC violations
   Final report                              failed at parasitic extraction
   Wall time                                 27 minutes, synthesis included
   ========================================= ====================================

The slack after global route was read with the report hook on the global route
database, with parasitics estimated from the global routes. The 738 violations
are metal spacing (306), shorts (154), end-of-line keep-out (149), end-of-line
spacing (82), corner spacing (40) and cut spacing (7), and 713 of them are on
M4. All of them lie on three of the nine macros (734 inside their outlines, 4
within 0.5 um), along their long edges. The macro has its 210 pins on M4 at
one long edge, 0.024 um wide at a pitch of 0.144 um, and M4 power rails across
its width. Those three macros stand 2 um to 2.5 um from their neighbours, the
halo set by ``MACRO_PLACE_HALO``. The flow wrote the final database, but
parasitic extraction in the final report refused the layout because of the
shorts (129 faults), so no slack after detailed routing was measured and
``make pnr`` stopped with an error.

A second run tested whether wider gaps between the macros clear the
violations. It repeated ``make pnr`` with ``MACRO_PLACE_HALO`` set to 6 um on
the command line, at commit 4b3e64f plus unit edits in progress. By then the
record buffer of ``lv_cavlc`` had become one macro wide, so the block had
36,293 cells and 5 macros, with a netlist slack of -105.6 ps. After global
route the setup slack was +69.6 ps and the hold slack +13.8 ps, the worst of
both corners. The router again stopped after 5 rounds, with 546 violations
(486 on M4), and every one of them lies on a macro (528 inside the outlines).
The final report failed as before (105 faults), after 22 minutes.

The wider halo lowered the count but did not clear it. The faults come from
access to the macro pins on M4, which the layout settings do not yet solve,
and the other blocks with register-file macros are expected to fail the same
way (not run). The two
runs took 49 minutes of wall time in all, on one core each.

7 Not Run
=========

The following were not run or did not finish, and are open.

* Layout of a unit to a clean route. Both runs of section 6 left DRC
  violations, and no slack after detailed routing was measured at either
  corner.
* Layout of the full build, of the other units and of ``lv_cavlc`` at full
  width. The full build and the engine are far past 40,000 cells.
* Equivalence with the RTL of every netlist but that of ``lv_cavlc``, and of
  any routed netlist.
* Simulation of a synthesized netlist. The macro models of ``syn/models``
  make it possible, and only the RAM mapping check (section 3) uses them.
* Hold timing in synthesis, which times setup only. Hold was read in layout
  after global route.
* Timing of the edge build (``rtl/lv_vdec_edge.f``).
