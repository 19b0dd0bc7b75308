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
The full build is synthesized whole by ``make synth`` and the edge build by
``make synth-edge``. Each unit of the full build is synthesized on its own by
``make synth-unit-NAME`` (all of them by ``make synth-units``), at the
full-build parameter values, and each unit of the edge build by ``make
synth-edge-unit-NAME`` (all of them by ``make synth-edge-units``) at the
edge-build values of the table below. ``UNIT_THREADS`` gives the threads of
a unit run (one by default) and ``SYNTH_THREADS`` those of a whole build
(four by default). Layout runs the
stock OpenROAD-flow-scripts flow on one unit at a time (``make pnr
PNR_TOP=NAME``, with the edge-build values unless ``PNR_PARAMS`` gives others)
with the settings of ``syn/config.mk`` and the same constraint file. A netlist
is proved equal to its RTL by ``make equiv-NAME`` or ``make
equiv-edge-NAME``, and the synthesized edge netlist is simulated by ``make
gls-edge`` and ``make gls-reset`` (section 8).

.. table:: Edge-build parameter values of the units

   ======================== ===================================================
   Unit                     Values
   ======================== ===================================================
   lv_sched                 NUM_ED 1, NUM_RE 1, NUM_CTX 16, HAS_L2 0,
                            MAX_WIDTH_MBS 120, MAX_HEIGHT_MBS 68
   lv_regs                  as lv_sched, and AXI_DW 128
   lv_axi_fabric            AXI_DW 128
   lv_ed                    MAX_WIDTH_MBS 120, MAX_HEIGHT_MBS 68
   lv_engine                MAX_WIDTH_MBS 120, MAX_HEIGHT_MBS 68, HAS_RC 0
   lv_writeback             HAS_RC 0
   lv_cabac, lv_cavlc,      MAX_WIDTH_MBS 120
   lv_intra, lv_deblock,
   lv_mvd
   ======================== ===================================================

The other units have no parameter that the builds set, so their edge-build
netlist is their full-build netlist. The tools that run
each step are listed in ``tools/README.rst``.

Synthesis times the netlist with ideal clocks and wires estimated from the
area, before any buffering or sizing by placement. Its slack is therefore
pessimistic. Synthesis also gives an estimate of the slack after layout
(wires, clock tree and port buffers), which is listed beside it. A path is
taken as failing when the netlist slack is negative. Synthesis times setup
at the slow corner only, and every synthesis target then times hold at the
ports of its netlist at the fast corner (section 4.4).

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
   Output delay, minimum        -50 ps       hold of 50 ps for the receiver
   False and multicycle paths   none
   ============================ ============ ===================================

Every input and output port, ``rst_n`` included, takes these delays. The 30%
budgets hold at the chip boundary. At a unit boundary inside the decoder the
far side is another unit, which may spend more or less of the period, so a
failing port path of a unit is a case for the two units together (section 5).

The minimum delays set the hold checks at the ports. An input may change
50 ps after the clock edge at the earliest, which stands for the fastest
clock-to-output and wire of the register that drives it. The minimum output
delay of -50 ps sets the hold requirement at an output to +50 ps, so an output
must keep its value until 50 ps after the edge. This is what the inputs of the
block it drives assume, so the two sides of a unit boundary agree. At the chip
boundary the 50 ps cover the hold time and clock skew of the receiving
register outside the chip.

3 RAM Macros
============

The RAM wrappers ``lv_ram_tp`` and ``lv_ram_sp`` hold a plain array in
simulation. When ``LV_RAM_MACROS`` is defined, which the synthesis script does,
an array of more than 4,096 bits is built as a grid of ASAP7 macros. Arrays
of 4,096 bits or fewer stay flops, unless the instance lowers this limit with
the ``lv_ram_tp`` parameter ``MIN_MACRO_BITS``, as the deblocking block store
does with 0 for its 128 x 16 arrays. The macro is chosen by depth as shown in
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
eight wrapper geometries (the 1024 x 480 deblocking line, padded columns,
several rows, a flop array, the 128 x 16 deblocking block array with macros
forced, and two one-port cases) against a plain array under random reads and
writes, same-address pairs included. The check was run and passed with the
eight geometries. A model changed to return the new word on a same-address read
made it fail with 1,012 mismatches.

The CABAC context banks use ``lv_ram_2r``, a flop array with one write port
and two registered read ports, because the register-file macros have one read
port. Every other wrapper in the design is ``lv_ram_tp``. Arrays written
outside the wrappers are built from flops whatever their size. The sample
storage of ``lv_deblock`` is in wrappers (section 5.3).

4 Synthesis Results
===================

4.1 Units
---------

Each unit was synthesized by ``make synth-unit-NAME`` at the full-build
parameters (480 MBs wide, four entropy decoders, two engines) on the tree of
commit c3ba6d6, with four threads (``UNIT_THREADS=4``) and two runs at a
time, on a machine shared with other work. The area is that of the cells and
macros. The estimate is the slack that synthesis expects after layout. TNS is
the sum of the negative netlist slacks. The results are given in the table
below.

.. table:: Unit synthesis at the slow corner, 2350 ps (make synth-unit-NAME)

   ================ ========= ========= ========= ====== ========= ========= ============ ========
   Unit             Cells     Registers Area      Macros Slack     Estimate  TNS          Commit
                                        (um2)            (ps)      (ps)      (ps)
   ================ ========= ========= ========= ====== ========= ========= ============ ========
   lv_ed            154,593   30,619    29,217    34     -123.4    +5        -3,500       c3ba6d6
   lv_engine        633,879   117,441   143,530   223    -217.1    -1        -102,428     c3ba6d6
   lv_sched         43,216    8,371     9,547     19     +79.6     +19       0            c3ba6d6
   lv_regs          36,931    8,277     5,184     0      +90.4     +2        0            c3ba6d6
   lv_axi_fabric    6,829     1,488     1,006     0      +50.3     +4        0            c3ba6d6
   lv_cabac         54,833    8,306     11,383    16     +9.5      +17       0            c3ba6d6
   lv_cavlc         38,631    8,307     7,546     8      +41.9     +31       0            c3ba6d6
   lv_inter         103,284   16,273    15,066    2      +127.4    +5        0            c3ba6d6
   lv_intra         24,663    3,996     8,853     20     +11.4     +6        0            c3ba6d6
   lv_iqit          74,628    14,694    10,632    0      -11.9     +2        -61          c3ba6d6
   lv_deblock       32,656    6,429     29,759    108    +260.6    +153      0            c3ba6d6
   lv_ref_fetch     197,605   34,491    35,198    36     -103.3    +13       -78,981      c3ba6d6
   lv_mvd           61,156    12,714    15,070    23     +65.9     +14       0            c3ba6d6
   lv_rec_rd        42,171    6,778     7,702     8      +9.7      -28       0            c3ba6d6
   lv_writeback     82,881    18,249    14,453    9      +100.0    +77       0            c3ba6d6
   lv_l2            190,015   41,741    129,795   300    -80.5     +45       -170         c3ba6d6
   lv_l2_bank       16,377    3,296     14,975    37     +91.7     +7        0            c3ba6d6
   lv_rc_decomp     97,049    19,256    14,954    3      +129.6    +79       0            c3ba6d6
   ================ ========= ========= ========= ====== ========= ========= ============ ========

Five runs have a negative netlist slack. The worst group of failing
endpoints of each is given in the table below, grouped by start and end
register, with the count of endpoints in the group among the 300 that the
log lists. Register names are those of the netlist, with bit indexes left
out.

.. table:: Worst failing endpoints of the unit runs (c3ba6d6)

   ============= ====================================== ====================================== ========= =====
   Unit          Start                                  End                                    Worst     Count
                                                                                               (ps)
   ============= ====================================== ====================================== ========= =====
   lv_engine     ``u_rec_rd.rec_index_reg``             ``u_rec_rd.u_emit.u_jobs.mem_reg``     -217.1    243
   lv_ed         ``u_sd.u_cavlc.u_resid.long_size_reg`` ``u_bsr.win_fill_reg``                 -123.4    9
   lv_ref_fetch  ``u_l1.forward_reg``                   ``u_l1.g_tags`` tag arrays             -103.3    300
   lv_l2         ``g_bank[3].u_bank.w_valid_reg``       ``e_retry_reg``, ``e_ready_reg`` and   -80.5     3
                                                        ``e_kind_reg`` of that bank
   lv_iqit       ``u_dequant.s2_mode_reg``              ``u_dequant.s3_value_reg``             -11.9     12
   ============= ====================================== ====================================== ========= =====

Every one of the 300 listed endpoints of ``lv_engine`` lies in the record
reader and starts at ``u_rec_rd.rec_index_reg``, and the estimate after
layout of ``lv_engine`` misses by 1 ps. The ``lv_rec_rd`` run meets the
clock in the netlist by 9.7 ps, but its estimate after layout misses by
28 ps. The other failing units meet the clock by the estimate after layout.
These paths were not traced further.

The three units whose RTL changed with the abort counts and the record checks
were synthesized again on the tree of commit 4f8de29, one at a time, with the
results below. In ``lv_engine`` the worst endpoints are now ``pred_reg`` of
``u_intra`` from its ``blk_reg``, and then ``next_reg`` of the record
unpacker from its ``in_block_reg``, none of them in logic that changed. The
``lv_rec_rd`` run misses from the same ``in_block_reg`` to the read address
of a record buffer macro. The output hold of the three runs is -14.7, -15.7
and -15.7 ps.

.. table:: Unit synthesis of the changed units (make synth-unit-NAME, 4f8de29)

   ================ ========= ========= ========= ========= ========= ============
   Unit             Cells     Registers Area      Slack     Estimate  TNS
                                        (um2)     (ps)      (ps)      (ps)
   ================ ========= ========= ========= ========= ========= ============
   lv_engine        633,830   117,490   143,532   -251.7    +11       -44,627
   lv_rec_rd        40,444    6,790     7,623     -81.2     +25       -266
   lv_writeback     83,001    18,241    14,456    +62.7     +66       0
   ================ ========= ========= ========= ========= ========= ============

The units whose RTL changed with the abort fill and the error record covers
were synthesized again on the tree of commit 36f1bcb (``lv_writeback`` at
c72f602, with the same write-back RTL), one at a time, with the results
below. In ``lv_engine`` the worst endpoint is the chroma sum register of
inter prediction from ``s0_select8_high_reg``, and in ``lv_rec_rd`` the
picture record walk from ``next_block_reg``, neither in logic that changed.
The worst path of ``lv_writeback`` lies in the compressor, and the fill's new
paths have 96.7 ps or more to spare.

.. table:: Unit synthesis of the changed units (make synth-unit-NAME, 36f1bcb)

   ================ ========= ========= ========= ========= ========= ============
   Unit             Cells     Registers Area      Slack     Estimate  TNS
                                        (um2)     (ps)      (ps)      (ps)
   ================ ========= ========= ========= ========= ========= ============
   lv_engine        638,616   118,123   144,282   -277.4    +24       -62,021
   lv_rec_rd        41,013    6,835     7,654     -39.6     0         -1,268
   lv_writeback     84,627    18,365    14,597    +55.3     +27       0
   ================ ========= ========= ========= ========= ========= ============

The kept tiles of small windows in
``lv_ref_fetch`` were synthesized at seven commits from e29101d to 284e692.
Six runs missed the clock by 48.7 to 247.1 ps, mostly on paths into the
walk's row address or the tag check's address, where synthesis had merged
the adders of the candidate row addresses into one adder behind a late
select. The run at bd6390f met it by 112.7 ps with four row address
registers per lane, but with them the lane proof (F1-lane) had not finished
after 11 minutes. The kept tiles also added about 21,000 registers and
13,600 um2. The change was taken back in 7d10eab, whose RTL is that of
2deeccb. The entropy
decoder loops named in section 5.1 each have a register, and the changes of
that section at commits f666ec0 to 3daef5b shortened the paths behind the
regular bin. The runs of both entropy units before and after these changes
are compared in the table below. The commit before them, bc1eac6, gave the
figures of a8705fa exactly.

.. table:: Entropy decoder units before and after the bin path changes (make synth-unit-NAME)

   ============ ========= ========= ========= ========= ========= ========= =========
   Unit         Slack     Slack     TNS       TNS       Cells     Cells     Failing
                bc1eac6   3daef5b   bc1eac6   3daef5b   bc1eac6   3daef5b   endpoints
                (ps)      (ps)      (ps)      (ps)                          listed
   ============ ========= ========= ========= ========= ========= ========= =========
   lv_ed        -79.2     -46.9     -4,697    -5,715    139,027   140,438   88, 171
   lv_cabac     -208.1    -4.1      -744      -4.1      56,641    55,025    6, 2
   ============ ========= ========= ========= ========= ========= ========= =========

The failing endpoints are counted among the 300 that the log lists. The worst
slack of ``lv_ed`` improved, but more of its endpoints fail by a little, and
its TNS grew. The runs are repeatable (the same tree gives the same netlist),
but each run of every unit meets the synthesis estimate after layout by 1 to
25 ps and trades the rest of the period for area. A change that shortens one
path therefore moves the netlist slack of logic that did not change. Commit
f27800c also registered the vector store write and the product of the
context initialization, which removed the two worst ``lv_ed`` paths of
3daef5b, but the runs at f27800c gave -173.1 ps for ``lv_ed`` (TNS -43,390,
worst path from the CAVLC residual decoder into the window of ``lv_bsr``) and
-162.8 ps for ``lv_cabac`` (TNS -1,689). The change was taken back, so the
tree after 3daef5b has the logic of 3daef5b.

The same logic was seen to move by up to 200 ps between runs on the loaded
machine (section 5.1), so a slack within some tens of picoseconds of zero is
not a firm pass or fail.

4.2 Whole builds
----------------

The edge build was synthesized whole by ``make synth-edge`` with four
threads (``SYNTH_THREADS=4``) on the tree of commit c3ba6d6. It has 797,979
cells, 154,352 registers and 146,366 um2, a netlist slack of -404.7 ps with a
TNS of -336,629 ps, and an estimate after layout of +2 ps. All 300 endpoints
that the run lists fail. The worst start at the CABAC residual parser's
``resid_read0_reg`` in the entropy decoder and end in the residual parser's
registers (``after_ctx_reg``, -404.7 ps, and the coded block flags). The run
took 219 s and 5.5 GB.

The full build was not synthesized on the RTL of commit c3ba6d6, because the
RTL settled too late for a run of its size before the results were due. Its
last result is that of commit a810d88 (-360.4 ps netlist slack, 1,940,845
cells, ``make synth``), on RTL that has changed in most units since.

4.3 Edge build without the compressor
-------------------------------------

The edge build writes no compressed copy, and since commit bb2dbfe its
write-back unit has no compressor (``HAS_RC`` = 0, unit interfaces,
section 3.14). The copy flag, the compressed tile counts, the compressed and
header address paths and the compressed and header phases of the abort fill
went with it. Commit df546e2 then keeps the address after the open burst and
the end of each beat in registers, because the unit at edge-build values
failed by 37.1 ps from the burst length through the join check into the
address queue. The write-back unit before and after is compared in the
table below. Before the change the unit had no parameter, so its
full-build netlist is also its edge-build netlist.

.. table:: Write-back unit at the edge-build values

   ===================== ================ ================ ================
   Item                  d217874, before  bb2dbfe          df546e2
   ===================== ================ ================ ================
   Cells                 82,314           29,455           29,967
   Registers             18,168           7,866            7,946
   Area                  14,385.7 um2     4,315.1 um2      4,362.6 um2
   Netlist slack         +101.6 ps        -37.1 ps         +69.3 ps
   Make target           synth-unit-      synth-edge-unit- synth-edge-unit-
                         lv_writeback     lv_writeback     lv_writeback
   ===================== ================ ================ ================

Commit e1f3f66 computes the end of each beat from the wrapped address, so
that the bound proof F3-bounds can hold it to the address by an invariant of
its harness, and gives +112.2 ps with 29,904 cells and 4,358.9 um2 (the
command of ``make synth-edge-unit-lv_writeback``). Its behaviour is that of
commit df546e2, and the other figures of the unit in this section are those
of commit df546e2. On commit e1f3f66 F3-bounds passed in 247 s and F3-reach
in 16 s (``make formal`` with ``FORMAL_TIMEOUT`` of 900 and 600 s). Under
their own limits of 90 s and 45 s both ran out of time on the loaded
machine, as F3-bounds did on commit d217874 before the change.

The unit loses 10,023 um2 (70%) and 10,222 registers. At the full-build
values (``HAS_RC`` = 1) the unit of commit df546e2 has 82,755 cells, 18,248
registers and 14,443.2 um2, and meets the clock by 61.3 ps (``make
synth-unit-lv_writeback``). The whole edge build at commit df546e2 (``make
synth-edge``, four threads) has 710,922 cells, 140,307 registers and
134,694.4 um2, and none of its 300 worst endpoints lies in ``lv_writeback``,
against 210 at commit e674a23. A run of ``make synth-edge`` on commit d217874,
before the change, was killed in its mapping step when the shared machine ran
out of memory, so the whole-build area before the change was not measured.

4.4 Hold at the ports
---------------------

Every synthesis target (``synth``, ``synth-edge``, ``synth-unit-NAME`` and
``synth-edge-unit-NAME``) times hold on its netlist with ``syn/port_hold.tcl``
in the static timing analyzer, at the fast corner (FF, 0.77 V, 25 C) with the
RVT cell libraries and the constraint file of section 2. The clocks are ideal
and the wires have no load, because the netlist has no clock tree before
layout. The script writes one line that begins with ``PORT_HOLD`` and gives
the worst hold slack of the paths to outputs and from inputs, with the count
of endpoints timed and failing on each side. A run without that line, or
without a timed path on either side, fails the target. A negative slack does
not fail it, because the layout's timing repair adds the hold delay and the
layout check fails a block with negative hold slack (section 6.1).

The results of the unit runs of section 4.1 are given in the table below.

.. table:: Hold at the ports, fast corner, ideal clocks (make synth-unit-NAME)

   ================ ========= ============== ========= ============== ========
   Unit             Outputs   Output         Inputs    Input          Commit
                    worst     endpoints      worst     endpoints
                    (ps)      failing        (ps)      failing
   ================ ========= ============== ========= ============== ========
   lv_ed            -15.7     188 of 474     0.0       0 of 12092     c3ba6d6
   lv_engine        -14.8     372 of 1260    0.0       0 of 10900     c3ba6d6
   lv_sched         -15.7     573 of 945     +9.0      0 of 5351      c3ba6d6
   lv_regs          -15.7     5862 of 6033   +47.6     0 of 7904      c3ba6d6
   lv_axi_fabric    -14.1     655 of 720     +10.9     0 of 1526      c3ba6d6
   lv_cabac         -15.7     22 of 96       +17.0     0 of 1703      c3ba6d6
   lv_cavlc         -14.7     87 of 94       +43.8     0 of 3298      c3ba6d6
   lv_inter         -18.2     135 of 137     0.0       0 of 827       c3ba6d6
   lv_intra         -0.3      1 of 316       +52.3     0 of 2286      c3ba6d6
   lv_iqit          -10.7     7 of 267       +49.3     0 of 3961      c3ba6d6
   lv_deblock       -18.1     2 of 282       +22.4     0 of 2360      c3ba6d6
   lv_ref_fetch     -14.7     545 of 634     +17.9     0 of 5849      c3ba6d6
   lv_mvd           -14.7     149 of 715     +18.2     0 of 6688      c3ba6d6
   lv_rec_rd        -15.7     910 of 914     0.0       0 of 4092      c3ba6d6
   lv_writeback     -16.5     17 of 658      +50.1     0 of 2083      c3ba6d6
   lv_l2            -15.7     270 of 597     0.0       0 of 15965     c3ba6d6
   lv_l2_bank       -15.7     19 of 426      +17.4     0 of 1502      c3ba6d6
   lv_rc_decomp     -9.8      54 of 324      +32.1     0 of 10586     c3ba6d6
   ================ ========= ============== ========= ============== ========

The edge build (``make synth-edge``, c3ba6d6) gives -14.7 ps at the outputs,
with 261 of 284 endpoints failing, and +51.2 ps at the inputs. The failing
output paths run from a register, mostly through one inverter, straight to
the port. At the fast corner such a path takes about 30 to 36 ps (29.7 ps
clock-to-output of DFFHQNx1 and 6.2 ps of inverter in ``lv_axi_fabric``),
short of the 50 ps that the next block's inputs assume. Every input path
meets hold. An input slack of 0.0 ps is a wire from an input straight to an
output.

5 Timing Changes and Failing Paths
==================================

5.1 CABAC context loop
----------------------

The context loop ran from the bank select of the context RAM through the bin
decode, the parsers' next state and context index, back to the RAM read
address. The parsers now compute their next state twice, once for each value
of the bin being decoded, and both successor contexts are read from the
context banks. The bin then only picks one of two registered states, so the
RAM is outside the loop, and one regular bin is still decoded every cycle.
``make perf`` gives the same bins per cycle as before (section 4 of Lobby-VDEC
Performance). The MB layer contexts (0 to 84 and 399 to 401) have small banks
of their own, so the MB parser's read is short, and the residual contexts are
read from the large banks.

The remaining long paths of the parser were cut as listed below.

.. table:: CABAC parser path changes

   =============================== ===============================================================
   Path                            Change
   =============================== ===============================================================
   Decoder overrun to next state   Applied after the pick, to the registers, and not inside both
                                   next-state copies
   Vector suffix range checks      Raised on the bin after the suffix, which is always the sign
   Neighbor availability, MB       Kept in registers loaded from the next MB address of both
   position at the row end         copies
   Vector magnitudes to contexts   The registered magnitudes are used, because the component just
                                   finished is never a neighbor of the next one
   Record words to the record RAM  Registered once before the record buffer, which reports busy
                                   while a word is held
   Context initial state           The ROM words are registered, and the product and the clip of
                                   the next cycle fill a register ahead of the bank write
   Regular bin to bit buffer       The window is merged behind the valid bits first and the bits
                                   used are shifted out of both. The buffer and fill count after
                                   the LPS and the MPS shift of each lane are formed while the
                                   compare runs, and the bin picks one
   Second bypass bin               Compared against one, two and three ranges at once
   Regular bin range and compare   Each candidate context (both RAM reads and the forwarded state)
                                   is decoded in an engine lane of its own, and the registered
                                   selects pick a lane after the compare. The LPS is taken when its
                                   range reaches the gap between range and offset, which comes from
                                   registers. All four LPS ranges of the table row are compared
                                   with the gap, and the range register picks a quarter after the
                                   compares
   Bit count after a regular bin   Formed for every shift, and the decoded shift picks one
   Forwarding compare              Made between the registered index and the one of the bin before,
                                   not between both successor indexes and the current one
   MB layer context increment      The MB parser gives a base and an increment of up to three from
                                   the neighbors. Each small bank reads the base's word or the one
                                   after it, and the increment only picks the bank after the read
   Suffix exit to the next context The way out of a vector or level suffix depends on the second
                                   bypass bin, and is kept out of the next context, because the bin
                                   after a suffix is always bypass. The level suffix range errors are
                                   raised on that bin
   Suffix value range              Checked on the sign bin after the suffix from the value
                                   register, because synthesis shared one adder between both values
                                   of the second bin and put the compare behind it
   Suffix sum                      Formed by a parallel prefix adder, which synthesis had built as a
                                   ripple chain of 17 bits
   Vector increment                Formed ahead from registers for every list, block and component,
                                   so the location of the next component only picks two bits
   Window overrun flag             Registered at the CABAC parser input (the flag is sticky)
   CAVLC neighbor availability     Registered a cycle after the MB address, which is set several
                                   cycles before the first coeff_token of the MB
   CAVLC level code                The operands are registered and summed in the cycle of the bank
                                   write, one cycle after the decode as before
   CAVLC element step              Taken from the Exp-Golomb validity rather than from a compare of
                                   the consumed length, which is never zero for a valid code
   MB vector magnitudes            Written by the MB parser's own register on the sign bin of a
                                   component, outside both successor copies, because the sign does
                                   not change them. The bin no longer selects these 384 bits
   MB record words                 Formed once from the parser registers, outside both successor
                                   copies, as they do not depend on the bin
   Record word select              The residual parser's run flag picks between the MB word and the
                                   block header, in place of the push flag, which waits for the bin
                                   and the overrun
   Residual overrun                Holds the busy flag alone, since the other registers are loaded
                                   again by the next start. The cancel no longer gates the enables
                                   of the whole state
   Window fill and stop offset     The six-bit consume meets a six-bit subtract for the fill and a
                                   seven-bit subtract and two compares for the stop bit offset
   =============================== ===============================================================

The table below gives the slack of the three entropy decoder units before the
changes (commit 18645aa, which gave the figures of the earlier runs exactly),
after the path cuts (ba45c08) and after the split of the MB parser (08559ba),
from ``make synth-unit-NAME``. The split left the MB parser's logic as it was
but for the two rows at the end of the table above, and it did not touch the
residual parser or ``lv_cavlc``. The residual parser's path still moved by 23
ps in the ``lv_cabac`` run, which gives the spread from one run to the next
on a changed design. None of the three meets the clock, and their remaining
paths are listed in section 5.4. The ``cabac`` test gives the same bins per
cycle at every step (1.016 on the I slices of the QP 18 stream).

.. table:: Entropy decoder slack at each step (make synth-unit-NAME)

   ============ ========= ========= ========= ============================================
   Unit         18645aa   ba45c08   08559ba   Worst path at the last run
                (ps)      (ps)      (ps)
   ============ ========= ========= ========= ============================================
   lv_ed        -167.0    -193.6    -275.4    MB parser into the residual parser's start
                                              and the large context banks
   lv_cabac     -66.3     -44.7     -67.6     Residual parser to the large context banks
   lv_cavlc     -111.4    -3.6      not run   Port ``bw_bits`` to the element count
   ============ ========= ========= ========= ============================================

At ba45c08 the worst ``lv_ed`` path was the reference list sort (-193.6 ps),
followed by the MB parser's neighbor increment to the bank select register
(-111.2 ps).

5.2 Port paths
--------------

The record writer registers the ring release position and the ring size
decode, and the inverse quantizer takes its coefficient beat through a
register slice, so that neither path starts at a port. The CAVLC paths from
``bw_bits`` are not registered, because the window is consumed in the cycle
it is decoded, and a register there would halve the symbol rate. The level
code and the neighbor availability were taken off them instead (section 5.1),
which leaves the element count at -3.6 ps in the ``lv_cavlc`` run. In
``lv_ed``, ``bw_bits`` comes straight from the window register of ``lv_bsr``,
so these paths have the whole period there. The CABAC parser registers the
window's overrun flag, and its other window ports feed only the bit buffer.

5.3 Deblocking storage and pipeline
-----------------------------------

The deblocking unit holds its MBs as 4x4 blocks of 128 bits in four slots.
A slot contains the 20 luma blocks of block rows -1 to 3 and the 12 chroma
blocks of rows -1 to 1 of both planes. The slots rotate through four roles:
input (written from the reconstruction stream, one block a beat), current
(filtered), left (its last block column is the p side of the current MB's left
edge) and output (read out into tiles and the line buffer). No MB is copied
between roles. Within a slot the blocks are split by the parity of block row
plus block column into two 128 x 16 arrays, so the two blocks of every edge
are in different arrays and are read in the same cycle. The eight arrays are
``lv_ram_tp`` instances with macros forced, three fakeregfile_32x46 each.

An operation reads its p and q block, forms the four lines of eight samples by
a fixed transpose (block rows for a vertical edge, block columns for a
horizontal one) and writes both blocks back five cycles after issue, if the
edge is filtered. Each filter sample is therefore chosen from two read ports
in two orientations, where it was chosen from one leg per operation before.
The filter takes two stages, and the edge information for the boundary
strength is gathered ahead of it. The block row above the MB is written from
the line buffer in the first four operation cycles, which read no block of
that row, so an MB still takes 48 operation cycles. The deblocking testbench
measures 61.6 cycles per MB on a 480 x 2 MB picture and 63.9 on an 8 x 4 MB
picture without flow control (make test-deblock), and fails a picture above
96. The smaller picture waits at each row end for the output of its last two
MBs.

The table below gives the area before and after for the units whose storage
or size changed.

.. table:: Area of the changed units (make synth-unit-NAME)

   ============ ========= ========= ========= ========= ========= =========
   Unit         Cells     Cells     Area      Area      Commit    Commit
                before    after     before    after     before    after
                                    (um2)     (um2)
   ============ ========= ========= ========= ========= ========= =========
   lv_deblock   161,479   76,374    44,215    34,589    4b3e64f   5f89f4d
   lv_deblock   76,374    29,547    34,589    29,284    5f89f4d   bd07722

   lv_iqit      72,975    73,442    10,354    10,438    88a022e   1ffa947
   lv_cabac     40,435    62,718    9,685     12,641    7368ade   3e4bb2d
   ============ ========= ========= ========= ========= ========= =========

Of the latest ``lv_deblock`` area, 23,116 um2 are the 84 line-buffer macros,
which did not change, and 1,978 um2 the 24 macros of the block store. The
cells outside the macros went from 11,473 to 4,190 um2, and the register count
from 19,561 to 5,403. The block store alone, before the output reads were
overlapped, gave 29,715 cells and 29,272 um2 at 58da924. The storage of
``lv_iqit`` was not changed. ``lv_intra`` and ``lv_iqit`` were split into
submodules at 1e7f06f (Lobby-VDEC Unit Interfaces, sections 6.2 and 6.3), and
each gave the same cells, area and slack as before the split. The scaling
pipeline of ``lv_iqit`` then took a register stage at its input, because the
path from the walker's scaling-list select through the weight multiply missed
the clock by 45.5 ps in the whole edge build (make synth-edge at 18645aa). Its
worst unit path is now the level multiply, and the stage added 217 registers
and 91 um2. ``lv_cabac``
grew by the second copy of both parsers' next-state logic and the second read
port of the context banks.

5.4 Failing paths
-----------------

The failing paths of the unit runs are given in section 4.1. Of the paths that this section listed from the earlier runs (at
08559ba and ba45c08 for the entropy units and 19e1b78 for the record reader),
the residual parser path into the large context banks, the sequencer into
``lv_bsr``, the reference list sort, the CAVLC Exp-Golomb path, the
``lv_cavlc`` element count from ``bw_bits`` and the record reader's ring
position now meet the clock in their unit runs. The MB parser still reaches
the context bank read data too late, now from its state register (-16.9 ps
in ``lv_ed``), and a CAVLC path into the window of ``lv_bsr`` still fails,
now from the residual decoder's ``long_size_reg`` (-33.6 ps in ``lv_ed``).

The two worst ``lv_engine`` paths of 19b3f96 were changed as follows.

* Commit d4640a4 keeps the full flag of ``lv_deep_fifo`` in a register,
  which every read clears and a write into the last free entry sets. The
  flag equals the pointer compare of the earlier FIFO in every cycle, and
  ``s_ready`` is taken from it. The record reader's unpack therefore sees the
  coefficient queue's ready without the pointer difference and the compare.
  Every user of the FIFO (the engine's coefficient, MB information and
  motion information queues, the reference lanes, ``lv_inter`` and
  ``lv_mvd_col``) keeps its behaviour, and a queue still takes a word in
  every cycle in which it is not full.
* Commit 3b79b3c decodes the line of a kept last fill beat as the beat is
  registered, into two one-hot halves of 16 bits (line name bits 7:4 and
  3:0), beside ``fill_valid_reg`` and from the same inputs. The L1 clears the
  pending bit of line i on bit i/16 of the upper half and bit i mod 16 of
  the lower one, so each register bit drives 16 lines and the clear lands in
  the same cycle as before.

A miter of the earlier and the new FIFO at depths 2, 4, 8, 64 and 512
proved by induction that the ready, the output valid, the pointers and the
RAM enables of both are equal in every cycle after reset. It was run once
with SymbiYosys and is not kept in the tree. The bound checkers now assert
in every testbench that a FIFO is ready whenever it is not full, and that
the L1's clear halves name the line of each fill done. Each of these
assertions failed on a copy of the tree with a fault planted for it (the
full flag set one entry early in top_p_cabac, the lower half off by one line
in ref_fetch_abort). The before and after runs are compared in the table
below.

.. table:: Engine paths before and after the changes (make synth-unit-NAME)

   ======================================= ============== ==============
   Item                                    19b3f96        3b79b3c
   ======================================= ============== ==============
   ``lv_engine`` netlist slack             -542.6 ps      -107.1 ps
   ``lv_engine`` TNS                       -226,091 ps    -6,710 ps
   ``lv_engine`` estimate after layout     -5 ps          +14 ps
   ``lv_engine`` failing endpoints listed  300            159
   Coefficient FIFO ready to the unpack    -542.6 ps      above +45.9 ps
   Fill valid flag to the pending bits     -272.4 ps      above +45.9 ps
   ``lv_ref_fetch`` netlist slack          +120.6 ps      -126.9 ps
   ``lv_ref_fetch`` estimate after layout  +4 ps          +4 ps
   ``lv_rec_rd`` netlist slack             +9.6 ps        +9.6 ps
   ======================================= ============== ==============

The ``lv_rec_rd`` run gives the same figures at both commits, because
neither change touches that unit.

At 3b79b3c the testbenches ref_fetch, ref_fetch_abort, ref_fetch_random,
ref_fetch_reverse, top_p_cabac, top_b_pyramid, top_one_re_l2, top_rc,
top_qp18, top_b_cqm8x8, top_pcm, edge_p_cabac and err_abort_ref pass, and
``make test-top_qp18`` and the perf_ibbp_cabac case of ``make perf`` print
the same figures as at 4119be3 (52.4 and 51.3 cycles per fully coded MB in
the record reader and 49.2 and 49.1 in ``lv_iqit``, RE 0 and RE 1; 117.9
busy and 83.0 counted cycles per MB). The fetch proofs F1-lane, F1-lane-reach,
F1-layout, F1-window, F1-base, F1-issue and F1-fetch-reach pass (``make
formal``). F1-lane, F1-issue and F1-fetch-reach needed 194, 156 and 42 s
against limits of 90, 30 and 30 s on a machine loaded about nine times over,
and were run with ``FORMAL_TIMEOUT`` of 900 s. The tree of 4119be3 took 134,
196 and 31 s under the same load.

The ``lv_ref_fetch`` run moved with each change on paths that neither
touches, from the tag check's set register into the tag arrays and the
lane walk. The run of the tree of commit 4119be3 gave the figures of
19b3f96 again (+120.6 ps), with the FIFO of d4640a4 alone it gave
+153.5 ps, with the L1 change alone -62.8 ps, and with both -126.9 ps. A
version that registered the whole clear mask of 256 bits gave -141.2 ps and
was not kept. Each run met its estimate after layout, by 2 to 46 ps.

5.5 Memory path
---------------

The write-back unit (with the compressor inside it), the L2 and the
decompressor were changed for timing as listed below. The write-back unit
now holds the compressor, the buffer layout and three units of its own
(Lobby-VDEC Unit Interfaces, section 3.14).

.. table:: Memory path changes

   =============== ======================================= ==========================================
   Unit            Failing path before                     Change
   =============== ======================================= ==========================================
   lv_l2           The fill write register of each bank    The bank registers the whole data RAM
                   fanned out unbuffered through the RAM   command (enable, write, address, data), so
                   address mux to the 32 data macros       the macros see flops, and a read sector
                                                           arrives a cycle later (six-beat port FIFO)
   lv_l2           ``cur_mb_addr`` through the priority    The RWS inputs are registered, the
                   compare into every bank's grants        priority is a register, and the
                                                           performance outputs are registered
   lv_l2           The forwarded tag row into the          Invalidation rows take a stage of their own
                   invalidation page compare and the       with the page compare from flops, tags are
                   lookup decision                         compared in both rows before the forward
                                                           select, and the outstanding fills of a
                                                           lookup's block are found in T
   lv_rc_decomp    The row decoder's leading-ones count    One-hot leading ones, the shift by k from
                   (a chain of increments) into the        flops, and one adder for the sample
                   128-bit code shift
   lv_rc_decomp    Header checks and offset sums into the  The tile's outcome is registered before the
                   L2 address port and the row windows     data read, and the tile bytes and row
                                                           starts are registered before the decoders
   lv_writeback    Ports ``s_tile_row``, ``s_tile_data``   Tile input register slice, a beat register
                   and ``s_start_width_mbs`` into the      before the address stages, and the layout
                   address stages, the row coders and the  started from the registered picture size
                   layout
   lv_writeback    The row coder's minimum tree of k and   Pairwise compares of all eight lengths, and
                   its chain of fourteen offset adds       offsets summed in groups of four
   =============== ======================================= ==========================================

The table below gives the result of ``make synth-unit-NAME`` before and after
the changes. The before figures are those of commit 18645aa.

.. table:: Memory path units before and after (make synth-unit-NAME)

   ============= ========= ========= ========= ========= ========= =========
   Unit          Cells     Cells     Slack     Slack     Commit    Commit
                 before    after     before    after     before    after
                                     (ps)      (ps)
   ============= ========= ========= ========= ========= ========= =========
   lv_l2         88,674    106,404   -786.9    +65.9     18645aa   39369c7
   lv_rc_decomp  73,098    86,466    -197.3    +67.7     18645aa   39369c7
   lv_writeback  77,285    79,331    -174.3    +22.3     18645aa   39369c7
   ============= ========= ========= ========= ========= ========= =========

The margins were seen to move by some tens of picoseconds between runs of the
same design, as noted for the entropy units in section 4. ``lv_l2`` grew by
the registered RAM commands, the wider output FIFOs and the miss-entry order
and ages that fills of requested sectors need (Lobby-VDEC Interface
Specification, section 6.6). The write-back unit's extra registers are the
tile input slice and the beat register.

5.6 Scheduler, registers and MV unit
------------------------------------

The three units were changed as listed in the table below. Each path that
started at a port now starts at a register at the unit input, and the longer
paths inside were cut. The adders that synthesis builds are ripple adders of
about 57 ps a bit at the slow corner, so no path holds a wide sum after other
logic.

.. table:: Path changes of the three units

   ============ ================================ ===============================================
   Unit         Path                             Change
   ============ ================================ ===============================================
   lv_sched     Watchdog limit to budget         Registered at the input, and the product built
                product                          from nibble slices summed over three cycles
   lv_sched     Context bases to descriptor and  The selected base is registered a state ahead
                status addresses                 of the add
   lv_regs      Event inputs to counters         Registered with the run bit. The 64-bit
                                                 counters carry between 32-bit halves through a
                                                 register, and a read adds the pending carry
   lv_mvd       Neighbour C to current block     The vector difference is added to every
                                                 predictor candidate while the median is picked
   lv_mvd       Reference base to co-located     The record base of the entry is formed from
                read address                     page numbers over two cycles after a restart
   lv_mvd       Picture width to layout          The layout starts a cycle after the picture
                                                 start, from the registered geometry
   lv_mvd       POC of the co-located entry to   The POC is registered beside the POC of the
                DistScaleFactor                  mapped reference
   ============ ================================ ===============================================

None of the changes lowers a rate. The MV unit still computes one partition a
cycle while the next is fetched, so an MB keeps the cycle count it had before,
within the engine's 96-cycle budget. The co-located reader waits two more
cycles after the first MB of a B slice and one more after a picture start.
``make perf`` was not run on these changes. The fence rules are not changed,
and the co-located reader judges its fence wait on the same entry and row as
before.

The table below gives the worst netlist slack of each unit before and after
the changes, from ``make synth-unit-NAME`` at 2,350 ps with SYNTH_THREADS=1.
The first column is the figure of section 4 before this change, and the
second a new run of the same target at commit 18645aa, the commit the
changes start from. Synthesis trades any spare time for area, so a slack a
few picoseconds above zero is a met path and not a margin.

.. table:: Worst netlist slack before and after (make synth-unit-NAME)

   ============ ============ ============ ============ ===========
   Unit         Before (ps)  At 18645aa   After (ps)   After at
                              (ps)                      commit
   ============ ============ ============ ============ ===========
   lv_rec_rd    -248.5       -186.8       see below    --
   lv_sched     -231.3       -208.7       +3.8         96d19c7
   lv_mvd       -182.3       -182.3       +71.1        96d19c7
   lv_regs      -117.1       -263.2       +67.5        96d19c7
   ============ ============ ============ ============ ===========

The runs of the same target on intermediate commits gave +213.8 ps
(``lv_sched``) and +66.9 ps (``lv_mvd``), which shows how far the figure
moves between runs.

The record reader was changed in the same way, and one run of the same
target gave +18.9 ps (cells 33,241, registers 5,539). Its ring inputs were registered at the unit
input, the burst length was formed a cycle ahead, every step size was added
to the consumed position ahead, the beats reached the record walk through a
register slice and the used references were taken a cycle after the slice
record. With these changes top_abort_drain failed. After the RE abort of a
picture, the next picture on the same engine counted one motion record too
many, and its write-back progress ran ahead of the acknowledged rows (the F1
checker of the write-back). Neither the registered ring inputs nor the slice
alone caused it, and the cause was not found, so the record reader was
returned to its previous form. The record reader of commit 19b3f96, with
its later residual rate changes, meets the clock in its unit run
(section 4.1).

5.7 Scheduler modules
---------------------

The scheduler was split into modules below the 600 lines of logic of the
style rules, with its ports and behaviour unchanged. ``lv_sched`` keeps the
dispatch to the engines, whose registers the F2 proofs and the bound
checkers read, and the admission flags that the dispatch reads. The
decoder dispatch moved into ``lv_sched_ed``, and the admission unit, the
status writer, the result table and the rest of the picture table into
``lv_sched_table``. The descriptor capture, the field checks and the size
unit moved out of ``lv_sched_admit`` into ``lv_sched_desc``. The table below
gives the lines of logic (lines that are neither blank nor comments) of each
file.

.. table:: Scheduler files, lines of logic

   =================== ======== =======
   File                Before   After
   =================== ======== =======
   lv_sched            871      592
   lv_sched_admit      672      561
   lv_sched_table      --       473
   lv_sched_desc       --       188
   lv_sched_ed         --       105
   =================== ======== =======

The scheduler tests err_reject, err_flush, top_sync_modes, top_multi_ctx,
top_async_tags, top_buffer_reuse, top_slot_reuse, err_watchdog and reset_mid
passed on the split at commit c55fdb3 (``make test-NAME``, run through
``dv/run_tests.sh``). The same run on commit e674a23, before the split, passed
err_reject, err_flush, top_async_tags, err_watchdog and reset_mid, and the
other four stopped at the testbench runner's wall-clock limit of 1,200 s on a
machine loaded several times over, which gives no verdict.
The proof files of the scheduler now read ``lv_sched_table.v`` and
``lv_sched_ed.v`` beside ``lv_sched.v``. F2-busy passed on the split (``make
formal PROOFS=F2-busy``, 304 s). F2-order passed its base case but its
induction did not finish within 1,200 s on the split, nor within 1,500 s on
commit e674a23 before it, on the same loaded machine, so it stands as not
proved here (its own limit is 360 s). The cover task F2-order-reach did not
finish within 1,200 s on the split either (its own limit is 240 s, and it was
not run before the split), and F2-dispatch stays a listed failure. Two mutant rows name
lines that moved: row 21 now names ``lv_sched_table.v`` and row 30
``lv_sched_desc.v``, with their text unchanged. The unit netlist of
``lv_sched`` at the split gave +286.6 ps with 44,324 cells (``make
synth-unit-lv_sched``) and was proved equal to its RTL (section 7).

6 Layout
========

6.1 Flow and checks
-------------------

``make pnr PNR_TOP=NAME PNR_PARAMS="NAME=VALUE .."`` synthesizes one block
with the script and constraints of section 1, runs the stock flow from
floorplan to the final report with the settings of ``syn/config.mk``, and
then reads the reports with ``syn/pnr_check.sh``. A flow hook
(``syn/pnr_report.tcl``) writes, after the final report, the setup and hold
slack at the WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C) corners, the
count of unrouted nets, the cell and macro area, the utilization and the
power at both corners. The check prints these and the router's violations by
type and layer, and passes only a block that has every net routed, no router
violation and no negative slack at either corner. The flow stops at
``PNR_TIME`` seconds (5,400 by default), and the check then fails with the
step the flow reached. The detailed route ends after ``PNR_ROUTE_TIME``
seconds (1,800 by default) with the violations it has left, so that the
final report still runs. When the route stops with nets still open, the flow
would end before the final report, so a hook after the detailed route
(``syn/route_open.tcl``, from commit 74434cf) records the open nets and lets
the flow go on, and the check then fails the block on that record. The
macros have one Liberty view, which serves at both corners.

The same configuration and constraint file serve every block. The edge build
is laid out unit by unit at its own parameter values (section 1, the default
of ``PNR_PARAMS``), because the whole build of some 780,000 cells is far past
what the flow takes in the time at hand. Of its units, ``lv_ed`` (140,438
cells in the full build), ``lv_engine`` (634,056), ``lv_inter`` (103,060),
``lv_mvd`` (60,528 at the edge width) and ``lv_ref_fetch`` (197,751) are past
40,000 cells, so they are laid out by their submodules. A run may name its
folder (``PNR_NAME``), so that runs of one block go side by side, lay the
macros out with the platform's settings (``PNR_MACRO_PINS`` = 0, a halo of
2 um and no pin placement hook) and lower the core utilization
(``PNR_UTIL``, 45% by default) for a block whose pins do not fit its core
edge.

6.2 Register-file pin access
----------------------------

The register-file macros have their signal pins on M4 along one long edge,
0.024 um square, one on every third M4 track. Their M4 power rails are
0.096 um wide and run across the macro, and they end 0.024 um behind the pin
column. About a quarter of the pins lie in line with a rail (52 of the 210
pins of fakeregfile_128x64 overlap a rail in y). For M4 wider than 0.024 um
the technology asks 0.072 um to any other shape, and line ends ask 0.04 um
end to end, so a wire or via enclosure of the router that comes closer to a
rail end than the pin itself breaks the rules. The M4 enclosure of the M4 to
M5 via reaches 0.023 um to either side of its centre, past the 0.012 um half
width of the pin. Where an M5 track crosses the middle of a pin column or its
inner half, the router's vias there reach towards the rail, and where one
track crosses the middle of the column, the pins of many nets are taken from
that one track. The fakeram7 macros share this pin and rail pattern (19 of the
75 pins of fakeram7_256x32 overlap a rail), so mapping the arrays to them does
not remove the cause.

The placement hook ``syn/macro_place.tcl`` runs after macro placement. It
mirrors each macro so that its pin edge faces the middle of the core, moves it
by less than one track pitch so that every pin lies on an M4 track and an M5
track runs along the pin's outer edge, and puts a soft placement blockage of
3 um in front of the pin edge. The halo is 4 um. The aim is that the router
reaches each pin from that outer track or on M4 from outside, with its shapes
within the pin on the rail side. On ``lv_cavlc`` this took the violations from
546 and 738 down to between 2 and 25 (section 6.3), but not to zero, and no
setting tried reached a clean route. The three placements were tried on a block of nine
fakeregfile_128x64 macros and 222 cells (``make pnr PNR_TOP=lv_ram_tp
PNR_PARAMS="WIDTH=192 DEPTH=384"``), where every pin is used. The results
are given in the table below. Each run was stopped early, after the count
shown, so the counts give a direction and not a final figure.

.. table:: Router violations of the macro test block by pin placement (make pnr)

   ============================== =========== ======================================
   M5 track relative to the pins  Violations  Kinds
   ============================== =========== ======================================
   Through the pin centres        1,555       Shorts on the one M5 track over the
   (commit 0192a83)               after 3     pin column, fixed spacing of via
                                  rounds      enclosures to the rail ends
   Halfway between (23e3fd0)      393 after   Fixed spacing on M4 to the rail ends
                                  6 rounds
   Along the outer edge (102a535) 1,165       Fixed spacing on M4 to the rail ends
                                  after 3     (the route of lv_cavlc below went on
                                  rounds      to 5)
   ============================== =========== ======================================

6.3 Layout of lv_cavlc
----------------------

Two earlier runs of ``make pnr`` on ``lv_cavlc``, with the macros as the
placer left them and a halo of 2 um (commit ec595a8) or 6 um (4b3e64f plus
unit edits), ended with 738 and 546 router violations, all of them at
register-file pins, and their final reports failed at parasitic extraction on
the shorts among them. With the pin placement of section 6.2, ``lv_cavlc``
was laid out at ``MAX_WIDTH_MBS`` = 120 (the edge build's width) by ``make
pnr`` with four cores for the flow, on a machine loaded several times over.
Its results are given in the table below.

.. table:: Layout of lv_cavlc, MAX_WIDTH_MBS = 120 (make pnr)

   ========================================= =====================================
   Item                                      Result
   ========================================= =====================================
   Commit                                    102a535 (RTL of 85a6652)
   Cells after synthesis                     37,123, of which 5 fakeregfile_128x64
   Netlist slack after synthesis             -128.9 ps
   Core utilization                          45% set, 48% after global route
   Hold buffers inserted                     546 after clock tree, 483 after
                                             global route
   Slack after clock tree, WC                setup +3.5 ps
   Slack after global route, WC              setup +68.4 ps, hold +15.7 ps
   Router violations                         686 after the first round, 5 after
                                             the exact solver in round 6, then
                                             between 2 and 25 in later rounds
   Wall time to the detailed route           19 minutes, synthesis included
   End                                       time limit in round 22 of the
                                             detailed route, 2 violations
   ========================================= =====================================

From the sixth round on the router left between 2 and 25 violations and no
short, all at or beside the register-file pin columns: fixed spacing on M4
between a pin's wire and the rail end behind it, metal spacing on M5 on the
track along the pins, and same-net spacing, while its exact solver kept
working on one net of five pins. The run reached its time limit of 6,000 s
(``PNR_TIME``) in round 22 of the detailed route, with 2 violations (same-net
spacing on M5) in the router's last report, and ``syn/pnr_check.sh`` failed
it with that step. The final report did not run, so no slack after detailed
routing was measured in this run.

A second run at commit b6023f3 repeated the layout with the detailed route
limited to 1,500 s (``PNR_ROUTE_TIME``), so that the final report would run.
The route ended at that limit with 6 violations on M5 and V4 at the pin
columns (cut spacing, end-of-line keep-out and end-of-line spacing). The final
report then stopped in the report hook, which wrote to a variable that the
flow's procedure scope hides (fixed at commit 720c7ba, not run again), so
again no slack after detailed routing, area after routing or power was
measured. Both runs are the two attempts at this layout, and neither passed.

6.4 Layouts at commit df546e2
-----------------------------

The layouts of this section were made on the RTL of commit df546e2 (the RTL
of every unit other than the write-back unit and its plumbing is the same
from commit d217874 on), each by ``make pnr`` with three cores for the flow,
at most two at a time, on a machine loaded several times over. The detailed
route had 1,800 s for the L2 bank, ``lv_intra`` and the first ``lv_deblock``
run, 2,400 s for the second ``lv_deblock`` run and 1,200 s for the others.
Nets routed counts the nets with two or more pins that have wires after
detailed routing, and every violation left by the router is given by kind.

The L2 bank (``lv_l2_bank``, bank 0, 8,802 cells and 36 fakeram7 macros:
32 of 256 x 32 and 4 of 128 x 64) was laid out twice, first with the
platform's macro settings and then with the pin placement hook of
section 6.2. Its RTL is being rebuilt, so these figures hold for the bank as
it is at commit df546e2. The results are given in the table below.

.. table:: Layout of one L2 bank (make pnr PNR_TOP=lv_l2_bank PNR_PARAMS=BANK=0)

   ============================== ===================== =====================
   Item                           Platform settings     Pin placement hook
                                  (PNR_MACRO_PINS=0)    (PNR_MACRO_PINS=1)
   ============================== ===================== =====================
   Netlist slack after synthesis  -20.9 ps              -20.9 ps
   Nets without wires             0                     0
   Router violations by round     840, 147, 23, 3, 3,   1,009, 165, 45, 33,
                                  0                     19, 2, 1, 1, 1, 1, 0
   Router violations at the end   0                     0
   WC setup, hold                 +93.2 ps, +59.9 ps    +104.3 ps, +82.5 ps
   BC setup, hold                 +527.1 ps, +8.4 ps    +540.6 ps, +12.6 ps
   Utilization                    47.9%                 48.3%
   Check of pnr_check.sh          passed                passed
   Flow steps, wall time          91 s                  105 s
   ============================== ===================== =====================

Both layouts pass every check of section 6.1. The platform's settings give
fewer violations in every round of the route (840 against 1,009 after the
first) and a clean route two rounds earlier, so the fakeram7 macros need no
hook. The routed netlists of both were proved equal to the RTL (section 7).

The units of the edge build that are laid out whole are given in the table
below, and those past 40,000 cells by their submodules in the table after it.

.. table:: Layout of edge-build units laid out whole (make pnr PNR_TOP=NAME)

   ===================== ================= ================= =================
   Item                  lv_intra          lv_deblock, 1st   lv_deblock, 2nd
   ===================== ================= ================= =================
   Cells, macros after   38,776, 4 of      29,979, 21 of     as the first
   synthesis             128 x 64          128 x 64 and 24
                                           of 32 x 46
   Netlist slack         -5.4 ps           +393.8 ps         +393.8 ps
   Router violations by  3,980, 1,238,     9,054, 4,159,     9,054 to 2,863 in
   round                 759, 833, 622,    3,182, 3,881,     20 rounds, 2,876,
                         621, 2, 2, 2, 2,  3,853, 3,259,     52
                         10, 10, 8, 4      3,400, 2,598,
                                           3,032, 2,463, 353
   End of the route      time limit        time limit, nets  time limit
                                           left open
   Router violations     4 end-of-line     353: 132 cut      52: 18 end-of-line
   left, by kind         keep-out (M5)     spacing, 92       keep-out, 12 cut
                                           end-of-line       spacing, 10
                                           keep-out, 50      end-of-line
                                           end-of-line       spacing, 8 metal
                                           spacing, 36 dead  spacing, 3 short,
                                           end, 26 corner    1 corner spacing
                                           spacing, 13 metal
                                           spacing, 3 min
                                           area, 1 open
   Nets without wires    0                 not reported      0
   WC setup, hold        +398.7, +65.9 ps  not reported      not reported
   BC setup, hold        +1146.4, +10.9 ps not reported      not reported
   Check                 failed on the 4   failed, the flow  failed, the final
                         violations        stopped at the    report stopped at
                                           open nets         the shorts
   ===================== ================= ================= =================

The write-back unit at the edge-build values (``HAS_RC`` = 0, 29,967 cells,
no macros, netlist slack +69.3 ps) was laid out once, and passed every check:
the router's violations fell from 1,648 through 185, 23, 5 and 3 to none in
the sixth round, every net has wires, and the slack after detailed routing is
+515.5 ps setup and +40.9 ps hold at WC and +1163.1 ps setup and +25.4 ps
hold at BC, at 50.6% utilization (``make pnr PNR_TOP=lv_writeback``). Its
routed netlist was proved equal to the RTL (section 7).

The four violations of ``lv_intra`` lie at register-file pins (the tie cells
of two fakeregfile_128x64 macros of the chroma line buffer, on the M5 track
along the pin column), the miss of section 6.2. The first ``lv_deblock`` run
ended its route at the time limit with 353 violations (105 on M4, 95 on M5
and 123 on V4, most over and beside the macros of the block store) and one
net left open, and the flow then stopped before its final report, so no slack
was measured. The router named the wires over the macros of the
information line as the main cause. The open-net hook of section 6.1 was
added for the second run, which had 2,400 s for the route. It ended at that
limit in round 21 with 52 violations (38 on M5) and no open net, and its
final report stopped at parasitic extraction on the three shorts, so again no
slack was measured.

.. table:: Layout of lv_inter by its submodules (make pnr PNR_TOP=NAME)

   ===================== ================= ================= =================
   Item                  lv_inter_chroma   lv_inter_rows     lv_inter_luma
   ===================== ================= ================= =================
   Cells after synthesis 4,553             16,842            11,136
   Netlist slack         +105.9 ps         -129.0 ps         +101.2 ps
   Utilization, set and  45%, 50.6%        30%, 35.8%        30%, 37.9%
   after routing
   Router violations by  382, 60, 29, 8,   2,456, 513, 72,   953, 149, 50, 9,
   round                 8, 0              19, 12, 0         2, 0
   Router violations     0                 0                 0
   left
   Nets without wires    0                 0                 0
   WC setup, hold        +263.4, +82.9 ps  +353.1, +43.0 ps  +317.3, +32.9 ps
   BC setup, hold        +986.0, +37.8 ps  +708.2, +28.9 ps  +1020.6, +20.0 ps
   Check                 passed            passed            passed
   ===================== ================= ================= =================

The first runs of ``lv_inter_rows`` and ``lv_inter_luma`` at 45% stopped at
pin placement, because their 3,179 and 2,530 ports did not fit the core edge
(at most 3,164 and 2,476 pin positions). They were laid out again at 30%.
``lv_inter_weight`` (10,405 cells) and the logic of ``lv_inter`` outside its
submodules (the job FIFO and the row selection) were not laid out. The
submodules are timed with the port delays of the constraint file, which give
each side 30% of the period, so a failing port path of a submodule is a case
for the submodule and its neighbour inside ``lv_inter`` together.

6.5 Layouts at commit bc1eac6
-----------------------------

The edge-build units of this section had not been laid out before, and their
RTL did not change in the last round of design changes. Each was laid out by
``make pnr PNR_TOP=NAME PNR_CORES=3`` at commit bc1eac6, one at a time, with
1,800 s for the detailed route, on a machine loaded several times over. The
4,445 pins of ``lv_axi_fabric`` did not fit the core edge at 45% (2,548 pin
positions), so it was laid out at 14%. ``lv_regs``, with 3,195 pins
and twice the area, was laid out at 20% without a run at 45%. The results are
given in the table below.

.. table:: Layout of edge-build units laid out whole at bc1eac6 (make pnr PNR_TOP=NAME)

   ===================== ================= ================= =================
   Item                  lv_axi_fabric     lv_regs           lv_sched
   ===================== ================= ================= =================
   Cells, macros after   7,432, 2 of       20,499, none      34,677, 6 of
   synthesis             64 x 64                             128 x 64 and 9
                                                             of 32 x 46
   Netlist slack         +115.1 ps         +262.6 ps         +64.3 ps
   Utilization, set and  14%, 19.8%        20%, 23.5%        45%, 55.6%
   after routing
   Router violations by  707, 71, 22, 7,   1,831, 345, 85,   4,341, 1,477,
   round                 6, 0              24, 13, 0         1,017, 1,064,
                                                             854, 694, 33, 4,
                                                             0
   Router violations     0                 0                 0
   left
   Nets without wires    0                 0                 0
   WC setup, hold        +289.5, +42.4 ps  +600.0, +76.4 ps  +317.1, +34.0 ps
   BC setup, hold        +635.4, +8.2 ps   +778.3, +30.4 ps  +669.9, +18.5 ps
   Check                 passed            passed            passed
   ===================== ================= ================= =================

``lv_mvd`` (60,528 cells at the edge width) was laid out by its submodules, as
given in the table below, with ``MAX_WIDTH_MBS`` = 120 for ``lv_mvd_nbr`` and
no parameter for the others.

.. table:: Layout of lv_mvd by its submodules at bc1eac6 (make pnr PNR_TOP=NAME)

   ===================== ================= ================= =================
   Item                  lv_mvd_direct     lv_mvd_col        lv_mvd_nbr
   ===================== ================= ================= =================
   Cells, macros after   15,560, none      5,402, 3 of       6,065, 5 of
   synthesis                               64 x 64           128 x 64
   Netlist slack         -122.2 ps         +462.7 ps         +149.6 ps
   Utilization, set and  45%, 51.9%        45%, 52.8%        45%, 56.1%
   after routing
   Router violations by  2,831, 771, 138,  425, 84, 25, 14,  1,929 to 582 in
   round                 30, 5, 0          9, 0              10 rounds, then
                                                             between 1 and 40
                                                             in 32 more
   End of the route      clean             clean             time limit
   Router violations     0                 0                 2 end-of-line
   left                                                      keep-out (M5)
   Nets without wires    0                 0                 0
   WC setup, hold        +138.3, +33.9 ps  +548.6, +35.1 ps  +283.0, +50.8 ps
   BC setup, hold        +925.3, +17.6 ps  +757.0, +11.9 ps  +624.4, +18.8 ps
   Check                 passed            passed            failed on the 2
                                                             violations
   ===================== ================= ================= =================

.. table:: Layout of lv_mvd by its submodules at bc1eac6, continued

   ===================== ============== ============== ============== ==============
   Item                  lv_mvd_out     lv_mvd_tables  lv_mvd_emit    lv_mvd_part
   ===================== ============== ============== ============== ==============
   Cells after synthesis 14,215         7,595          6,593          131
   Netlist slack         -202.8 ps      +830.3 ps      +711.8 ps      +396.3 ps
   Utilization, set and  19%, 25.3%     33%, 41.1%     26%, 38.7%     45%, 77.7%
   after routing
   Router violations by  1,196, 166,    295, 32, 1, 0  689, 140, 17,  12, 0
   round                 18, 6, 5, 0                   4, 2, 0
   Router violations     0              0              0              0
   left
   Nets without wires    0              0              0              0
   WC setup, hold (ps)   +10.7, +28.4   +1291.8, +21.5 +890.2, +24.5  +358.5, +167.2
   BC setup, hold (ps)   +858.4, +18.2  +1466.9, +12.9 +1273.1, +17.6 +659.1, +130.5
   Check                 passed         passed         passed         passed
   ===================== ============== ============== ============== ==============

None of these four has a macro. The first runs of ``lv_mvd_out``,
``lv_mvd_tables`` and ``lv_mvd_emit`` at 45% stopped at pin placement (4,493,
2,536 and 2,575 pins against 2,996, 2,192 and 1,996 positions), and they were
laid out again at the utilization given. ``lv_mvd_part`` is combinational.
The logic of ``lv_mvd`` outside its submodules (the MB state, the vector
difference store and the walk) was not laid out.

The netlist slack of ``lv_mvd_direct`` and ``lv_mvd_out`` is that of a path from a port, which
starts at the 705 ps input delay of the constraint file, and both blocks
meet the clock after layout. The two violations left in ``lv_mvd_nbr`` lie at the
register-file pins of its line buffer, the miss of section 6.2.

7 Equivalence
=============

``make equiv-NAME`` proves the netlist of ``make synth-unit-NAME`` equal to
the RTL of the unit with the equivalence checker, and ``make equiv-edge-NAME``
does the same for the netlist of ``make synth-edge-unit-NAME``, with the RAM
macros as black boxes compared at their pins (``tools/lv_equiv.sh``). Only a
proof counts as a pass, and a run that ends without an answer is listed as
not proved. The checker could not read the synthesis stages as hints for a
block with macros, because the stages name the macros, whose boxes it does
not take there, so those proofs ran without hints.

The units whose RTL was not changed in the last round of design changes were
proved one at a time at commit bc1eac6, on the netlists of section 4 for the
full build. A submodule without parameters has one netlist for both builds.
The time is that of the make target, with the synthesis of the edge-build
netlist included. The results are given in the table below.

.. table:: Equivalence at commit bc1eac6

   ===================== ======= ======== ===================== ============================
   Netlist               Values  Cells    Result                Make target
   ===================== ======= ======== ===================== ============================
   lv_sched              full    44,404   equivalent, 166 s     ``equiv-lv_sched``
   lv_regs               full    36,690   equivalent, 83 s      ``equiv-lv_regs``
   lv_axi_fabric         full    6,829    equivalent, 20 s      ``equiv-lv_axi_fabric``
   lv_writeback          full    82,559   equivalent, 326 s     ``equiv-lv_writeback``
   lv_deblock            full    32,656   equivalent, 107 s     ``equiv-lv_deblock``
   lv_mvd                full    61,304   equivalent, 335 s     ``equiv-lv_mvd``
   lv_intra              full    24,663   no answer in 3,600 s  ``equiv-lv_intra``
   lv_sched              edge    34,677   equivalent, 267 s     ``equiv-edge-lv_sched``
   lv_regs               edge    20,499   equivalent, 35 s      ``equiv-edge-lv_regs``
   lv_axi_fabric         edge    7,432    equivalent, 14 s      ``equiv-edge-lv_axi_fabric``
   lv_writeback          edge    29,904   equivalent, 126 s     ``equiv-edge-lv_writeback``
   lv_deblock            edge    29,979   equivalent, 275 s     ``equiv-edge-lv_deblock``
   lv_mvd                edge    60,528   equivalent, 323 s     ``equiv-edge-lv_mvd``
   lv_intra_plane        none    2,452    equivalent            ``equiv-edge-lv_intra_plane``
   lv_intra_edge4        none    3,075    equivalent            ``equiv-edge-lv_intra_edge4``
   lv_intra_filter8      none    696      equivalent            ``equiv-edge-lv_intra_filter8``
   lv_intra_pred8        none    3,884    equivalent            ``equiv-edge-lv_intra_pred8``
   lv_intra_pred16       none    3,206    equivalent            ``equiv-edge-lv_intra_pred16``
   lv_inter_rows         none    16,842   equivalent            ``equiv-edge-lv_inter_rows``
   lv_inter_luma         none    11,136   equivalent            ``equiv-edge-lv_inter_luma``
   lv_inter_chroma       none    4,553    equivalent            ``equiv-edge-lv_inter_chroma``
   lv_inter_weight       none    10,405   equivalent            ``equiv-edge-lv_inter_weight``
   lv_axi_fabric routed  edge    7,432    equivalent, 7 s       ``equiv-routed``
   lv_regs routed        edge    20,499   equivalent, 25 s      ``equiv-routed``
   lv_sched routed       edge    34,677   equivalent, 137 s     ``equiv-routed``
   lv_mvd_direct routed  none    15,560   equivalent, 21 s      ``equiv-routed``
   lv_mvd_out routed     none    14,215   equivalent, 15 s      ``equiv-routed``
   lv_mvd_tables routed  none    7,595    equivalent, 9 s       ``equiv-routed``
   lv_mvd_emit routed    none    6,593    equivalent, 6 s       ``equiv-routed``
   lv_mvd_nbr routed     edge    6,065    equivalent, 6 s       ``equiv-routed``
   lv_mvd_col routed     none    5,402    equivalent, 9 s       ``equiv-routed``
   lv_mvd_part routed    none    131      equivalent, 4 s       ``equiv-routed``
   ===================== ======= ======== ===================== ============================

Cells are those of the synthesized netlist (before layout for a routed
one). The routed netlists are those of the layouts of section 6.5, each
proved with ``PNR_TOP`` (and ``PNR_PARAMS`` for ``lv_mvd_nbr``) of its
layout. ``lv_intra`` had ``EQUIV_BUDGET`` = 3,600 s and every other run the
default of 1,800 s. The ``lv_intra`` run ended without an answer, with 56
compare points undecided and 1,181 registers without a partner, so it is not
proved. The submodules of ``lv_intra`` cover all of its logic except the
line-buffer wrappers, the MB state and the two output FIFOs in ``lv_intra``
itself, and those of ``lv_inter`` all but its job FIFO and row selection.
The units changed between bc1eac6 and 19b3f96 (``lv_ed``, ``lv_cabac``,
``lv_iqit``, ``lv_ref_fetch``, ``lv_rec_rd``, ``lv_rc_decomp`` and
``lv_engine``) were not proved (section 9).

The units changed by the flush rule and the pair fix were proved again on
their netlists of section 4.1, ``lv_sched`` on commit a0313df (equivalent,
about 3 minutes) and ``lv_regs`` on the RTL of aea3cab, which a0313df keeps
(equivalent, under a minute), both with ``make equiv-NAME`` at full-build
values. ``make equiv-lv_ed`` on the netlist of aea3cab ran 28 minutes and
ended without an answer (exit 2, no relation found between the registers),
so ``lv_ed`` is not proved.

The proofs of the earlier round at commit df546e2 that were not repeated
at bc1eac6 are given in the table below. The shared include file and some of
these blocks have changed since, so they hold for the netlists of commit
df546e2 only.

.. table:: Earlier equivalence runs at commit df546e2

   ====================== ======= ======== ===================== ============================
   Netlist                Values  Cells    Result                Make target
   ====================== ======= ======== ===================== ============================
   lv_intra               edge    38,776   no answer in 4,500 s  ``equiv-edge-lv_intra``
   lv_inter               none    103,060  no answer in 1,800 s  ``equiv-edge-lv_inter``
   lv_l2_bank routed (1)  BANK 0  8,802    equivalent            ``equiv-routed``
   lv_l2_bank routed (2)  BANK 0  8,802    equivalent            ``equiv-routed``
   lv_inter_chroma routed none    4,553    equivalent            ``equiv-routed``
   lv_writeback routed    edge    29,967   equivalent, 120 s     ``equiv-routed``
   lv_intra routed        edge    38,776   no answer in 3,600 s  ``equiv-routed``
   ====================== ======= ======== ===================== ============================

The two routed L2 banks are those of the platform's macro settings (1) and
of the pin placement hook (2) of section 6.4.

8 Netlist Simulation
====================

The synthesized edge netlist is simulated with the ASAP7 cell models and the
macro models of ``syn/models``, without timing. ``make gls-edge`` runs the
top-level stream tests named in ``GLS_TESTS`` on it, by default
``edge_i_cabac`` (three CABAC I pictures) and ``edge_p_cabac`` (the CABAC I
and P pictures of ``top_p_cabac`` on the edge build), each with the
testbench and expected pictures of its RTL test (``make gls-test-NAME`` runs
one). ``make gls-reset`` starts the netlist with every register unknown, holds
reset for 16 cycles with idle inputs, and checks the 13 control outputs
(every valid, ready and last of both interfaces, ``m_axi_awlock`` and
``irq``) at the end of reset and in each of the 32 cycles after it. Both run
outside CI on the netlist of ``make synth-edge``. The results are given in the
table below.

.. table:: Netlist simulation of the edge build

   ====================== ============ ==============================================
   Target                 Netlist of   Result
   ====================== ============ ==============================================
   ``gls-test-``          e674a23      Passed: the three pictures match the expected
   ``edge_i_cabac``                    pictures word for word, 25 checks, 44,469
                                       cycles (988.2 per MB)
   ``gls-reset``          e674a23      Passed: all 13 control outputs known at the
                                       end of reset and in each of the 32 cycles
                                       after it (429 checks)
   ``gls-reset``          df546e2      Passed, as above (429 checks), 177 of the
                                       313 data output bits unknown after reset
   ``gls-test-``          df546e2      Passed: the five pictures match the expected
   ``edge_p_cabac``                    pictures word for word, 31 checks, 109,649
                                       cycles, status entries at the cycles of the
                                       RTL run
   ====================== ============ ==============================================

The RTL run of ``edge_i_cabac`` gave the same counts as the netlist at
commit e674a23: 44,469 cycles, 43,652 busy engine cycles and 39,582 bins, so
the netlist decodes the stream cycle for cycle as the RTL does. The RTL run
of ``edge_p_cabac`` at commit df546e2 (``make test-edge_p_cabac``) passed
with 31 checks in 109,649 cycles, its five status entries at cycles 30,018,
50,161, 69,840, 89,932 and 109,752, with 108,773 busy engine cycles and
100,087 bins. The netlist run gave the same figures, so it decodes the P
stream cycle for cycle as the RTL does. It took about 70 minutes on the
loaded machine. The data outputs are not reset, so their
unknown bits after reset are expected.

9 Misses and Not Run
====================

The clock is missed at commit c3ba6d6 by the netlists listed below, each
with the section that gives its paths.

* ``lv_engine`` -217.1 ps (estimate after layout -1 ps), ``lv_ed``
  -123.4 ps, ``lv_ref_fetch`` -103.3 ps, ``lv_l2`` -80.5 ps and ``lv_iqit``
  -11.9 ps (section 4.1).
* ``lv_rec_rd`` meets the clock in the netlist, but its estimate after layout
  misses by 28 ps (section 4.1).
* The edge build, whole: -404.7 ps of netlist slack and a TNS of -336,629 ps,
  with the estimate after layout meeting the clock by 2 ps (section 4.2).
* The full build, whole: not synthesized at commit c3ba6d6 (section 4.2).
* Hold at the output ports before layout: every unit and the edge build have
  output paths with negative hold slack at the fast corner, down to -18.2 ps
  (section 4.4), which the layout must repair.

The register-file pins remain a listed miss of the layout (section 6.2). The
router violations left at register-file pins, per unit, are given in the
table below.

.. table:: Router violations left at register-file pins

   ===================== ========== ===========================================
   Unit                  Violations Run
   ===================== ========== ===========================================
   lv_cavlc              2 and 6    102a535 and b6023f3 (section 6.3)
   lv_intra              4          df546e2 (section 6.4)
   lv_deblock            --         not separated from the other 52 (section 6.4)
   lv_mvd_nbr            2          bc1eac6 (section 6.5)
   ===================== ========== ===========================================

The layouts that missed after two attempts are listed below with their best
figure. ``lv_mvd_nbr`` had one attempt.

* ``lv_cavlc``: 2 violations at the time limit, no slack after detailed
  routing (section 6.3).
* ``lv_deblock``: 52 violations (3 shorts) and every net
  routed at the time limit of the second run, whose final report stopped at
  parasitic extraction, so no slack after detailed routing was measured
  (section 6.4).

The following were not run or did not finish, and are open.

* Layout of the full build and of the edge build as a whole, both far past
  40,000 cells. Of the edge build, ``lv_ed``, ``lv_engine`` whole,
  ``lv_ref_fetch``, ``lv_rec_rd``, ``lv_iqit``, ``lv_cabac``,
  ``lv_inter_weight``, and the logic of ``lv_inter`` and of ``lv_mvd``
  outside their submodules were not laid out, for lack of time on a machine
  shared with other work. The layouts of section 6.4 were made on the RTL of
  commit df546e2, and the shared include file and the L2 bank have changed
  since, and they were not repeated on the RTL of commit 19b3f96.
* Equivalence of the units changed between bc1eac6 and 19b3f96 (``lv_ed``,
  ``lv_cabac``, ``lv_iqit``, ``lv_ref_fetch``, ``lv_rec_rd``,
  ``lv_rc_decomp`` and ``lv_engine`` whole), and of ``lv_cavlc``, ``lv_l2``
  and ``lv_l2_bank``, whose RTL is that of bc1eac6 but which were not run.
  ``lv_cavlc`` was last proved at 85a6652.
* Equivalence of the whole ``lv_intra`` (no answer in 3,600 s at bc1eac6) and
  of the whole ``lv_inter`` (not run at bc1eac6, no answer in 1,800 s at
  df546e2). Both are proved by their submodules only (section 7).
* Equivalence of the routed netlists of ``lv_inter_rows`` and ``lv_inter_luma``.
* Netlist simulation (section 8) on the edge netlist of commit 19b3f96,
  of B pictures and of the full build.
* The whole-build area of the edge build before the compressor was taken
  out (section 4.3).
* Hold between registers before layout. Synthesis times setup only, and the
  port hold step of section 4.4 times the ports only. Hold between registers
  is read in layout.
* Layout with the present constraint file. The layouts of section 6 were made
  with a minimum output delay of +50 ps, under which no output path can fail
  hold, so their hold slacks do not cover the output ports.
