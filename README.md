# Lobby-VDEC

Lobby-VDEC is an H.264/AVC High Profile 4:2:0 8-bit progressive video decoder
subsystem for a video-analytics SoC. The host driver parses SPS and PPS,
manages the DPB and queues one descriptor per picture; the block decodes
everything from the slice header down and writes tiled pictures to memory. It
has a 32-bit AXI4-Lite register port with an interrupt and one AXI4 master
(256-bit in the full build, 128-bit in the edge build), on one clock, with a
target of 425 MHz on ASAP7.

```
 s_axil --> lv_regs <--> lv_sched ---------- dispatch ----------+
    irq <--'              |   |                                  |
                          |   +--> lv_ed x4 -------------> lv_engine x2
                          |        bsr, slice_hdr,  record   rec_rd, mvd, ref_fetch (L1),
                          |        cabac | cavlc,   rings    inter, iqit, intra, deblock,
                          |        rec_wr           (DRAM)   writeback
                          |           |                 |          |
                          +-----------+--- every memory port ------+
                                           |
                                     lv_axi_fabric --> m_axi (AXI4)
```

Entropy decoding is decoupled from reconstruction through syntax-record rings
in memory. Two reconstruction engines decode two pictures at once, and an
engine that needs rows the other has not written waits on a progress fence.
The design is specified in `doc/interface.rst` (ports, registers, descriptor,
status, buffer layout, records, compressed format, frame-parallel protocol,
errors) and `doc/units.rst` (interfaces between units); `doc/design_review.rst`
keeps the review findings and the tests that cover them.

## What works

| Feature | State | Shown by |
|---|---|---|
| I and P pictures, CABAC and CAVLC, 4x4 and 8x8 transforms, intra 4x4/8x8/16x16, scaling lists | Frame-exact against ffmpeg at 200-cycle latency and 80% ready | `make test` (top_i_*, top_p_*, top_slices, top_qp18, top_qp_range, top_odd_size, top_one_mb_wide, top_max_width, edge_*) |
| Full build (4 entropy decoders, 2 engines, 32 contexts) and edge build (1, 1, 16, 128-bit) | Both lint and decode | `make lint`, top_multi_ctx, edge_i_cabac, edge_max_width |
| Scheduler: rejection, status ring, flush, sync and async dispatch, fences, buffer reuse hold, watchdog and abort fill | Status entries match the scheduling reference model | err_*, top_sync_modes, top_multi_ctx |
| Frame-parallel cases of the design review: ring release order, abort drain, one output buffer on both engines, slot reuse, decode tag reuse, sync pairs that cannot form | Pass on two engines | top_ring_order, top_abort_drain, top_same_output_pair, top_buffer_reuse, top_slot_reuse, top_async_tags, top_sync_pairs |
| Errors and resets: truncated and corrupt slices, missing slices, AXI errors, reset in mid-decode, first access after reset, random start state | Every picture returns a status; intact pictures match ffmpeg | err_*, reset_*, random_state |
| Entropy units | Model encoders written from the standard, record for record | test-cabac, test-cavlc |
| Inter prediction and deblocking units | Independent models, sample for sample | test-inter, test-deblock |
| Protocol models (progress, fences, holds, invalidation, RWS; L2 pipeline) | No error at the sizes stated in the specification, section 8.8 | `make model` |

Not built yet: B pictures, direct and weighted prediction, the shared L2,
recompression, reference-window synchronization in the memory path, and the
corruption campaign. See the known issues.

## Measured results

| Figure | Measured | Target | Make target |
|---|---|---|---|
| CABAC bins per cycle, whole entropy decoder, I pictures at QP 18 | 1.022 | 0.9 | `make perf` |
| RE cycles per MB, CAVLC I and P, 320x240 | 100.6 | 96 (on IBBP) | `make perf` |
| RE cycles per MB, CABAC I and P, 320x240 | 138.8 | 96 (on IBBP) | `make perf` |
| Mutants (deliberate test bugs) | 27 of 30 killed, 2 waived, 1 known issue | 30 killed, at most 2 waived | `make mutants` |
| RTL line and branch coverage, 37 tests | 97.2% and 93.1% | 90% each | `make coverage` |

The engine figures are on I and P streams because B pictures are not built;
the target's condition (IBBP) could not be measured. Synthesis and layout
figures are in `doc/implementation.rst`, performance details in
`doc/performance.rst`, formal results in `doc/verification.rst`.

## Running

CI runs `make lint test elab mutants` through `.ci/run`, which installs what it
uses (11 minutes on an otherwise idle 8-core machine). The other targets run outside CI.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds; register header check |
| `make test` | Model unit tests, then every testbench in `dv/tb/` in parallel (`TESTS=...` to choose) |
| `make elab` | Synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` (deliberate test bugs) to a copy and runs its test |
| `make model` | Murphi protocol models |
| `make formal` | SymbiYosys proofs |
| `make coverage` | Line and branch coverage of the RTL under Verilator |
| `make perf` | Performance streams and report |
| `make synth`, `make synth-units` | Synthesis of the full build, or unit by unit at full-build parameters |
| `make pnr` | Layout of lv_cavlc at 120 MBs wide through the stock OpenROAD-flow-scripts flow |

A test passes when the simulator exits 0 and reports `TEST PASSED checks=N`
with N above zero. A test that fails on a known design gap carries a
`KNOWN_ISSUE` file and is reported without failing the run. The tools behind
each step, and their versions, are listed in `tools/README.rst`.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL; `lv_vdec_full.f` and `lv_vdec_edge.f` are the build lists |
| `rtl/include/lv_defs.vh` | Shared widths, fields, offsets and codes |
| `sw/include/lv_vdec_regs.h` | Register header, generated from `lv_defs.vh` by `sw/gen_regs.py` |
| `dv/` | Testbenches, bound checkers, reference and host models, stream cases, formal, protocol models, mutants, performance |
| `doc/` | Specification, unit interfaces, design review, test plan, implementation and performance |
| `syn/` | Constraints, RAM macro mapping and layout settings |
| `tools/` | Tool-specific make include and scripts |

## Known issues

Each line gives the issue and its reason or measured figure.

1. B pictures, spatial and temporal direct prediction and the co-located read are not built. The MBs of B slices are concealed and the picture reports CONCEALED (`make test-top_bframes`, a listed known issue).
2. Explicit and implicit weighted prediction are not built. A P slice with explicit weights is decoded with default weighting and no error flag, so such a stream decodes wrong without a report.
3. The shared L2, recompression and reference-window synchronization in the memory path are not built. The L2 and recompression enables have no effect, and the compressed copy and size headers are written only by the abort fill (`make test-top_rc`, a listed known issue).
4. Engine rate: 99.5 to 146.7 cycles per MB on I and P streams against the 96-cycle target, which is stated for IBBP streams (`make perf`). Write-back and, on CABAC streams, the entropy decoders are the limits. A fully coded MB takes lv_iqit 52 to 55 cycles against 48, and lv_inter takes 192 cycles for an MB of sixteen 4x4 partitions, so bi-prediction will need a wider inter path.
5. Clock: synthesis at the slow corner misses 2.35 ns in 11 of 15 units (worst netlist slack -296 ps, lv_ref_fetch) and by -865 ps in the full build, through the CABAC context loop (`make synth`, `make synth-units`; a case per unit in `doc/implementation.rst`). The synthesis estimate after layout is positive for every unit.
6. Layout: `make pnr` (lv_cavlc at 120 MBs wide) ends with router DRC violations at the register-file macro pins (546 after a wider halo), so no slack after detailed routing exists yet.
7. A hang remains: if an AXI read error destroys a picture's end-of-picture record and no later picture follows on that ring, the record reader waits for records that never come, and its watchdog does not count those cycles.
8. Formal (`make formal`, exits non-zero): the fence property holds only to depth 16, the write-bounds property to depth 18 (without the abort fill), and the progress, order and dispatch-bound properties are undecided. The write-bounds proof found an address wrap at the top of the address space, now fixed in lv_writeback.
9. During the abort fill, progress advances on the raw rows before their compressed copies and size headers are written (found by reading, not by a test).
10. Mutants: one fault survives as a listed known issue (in the CABAC MB parser's address-error branch, believed equivalent but not proved), and two are waived with their reasons (`make mutants`, `dv/mutants/mutants.tsv`).
11. Line and branch coverage is not yet part of CI. The figures come from one complete run of `make coverage`; one exclusion (the unused one-port RAM wrapper) was added after it, so the target has not yet been seen to exit 0. lv_slice_hdr, lv_slice_rec and lv_ref_list are under 90% on their own.
12. The engine has no input telling it that RWS blocks it, so RWS waits would count toward its watchdog once the L2 exists, and `cur_mb_addr` gives the MBs written back, not the MB being fetched.
13. lv_cabac_mb (about 1,400 lines), lv_rec_rd (890), lv_mvd (780) and lv_regs (635) are past the 600-line split guideline.
14. The elaboration check warns at 42 places that a read of a non-power-of-two array can pass its end (mostly lv_axi_fabric, lv_sched and lv_ring_release), where the netlist gives any value.
15. The bound checkers run in the unit tests and in four top-level scenarios (`make test-chk_p_cavlc`, `chk_hostile`, `chk_watchdog`, `chk_multi_ctx`); the other top-level tests run without them. chk_watchdog fails because the engine's abort flush drops valid on lv_iqit's input streams, which the checkers do not yet allow, and chk_multi_ctx fails because the fabric's write-order FIFO sees a push withdrawn while full. Both are listed known issues that need analysis.
16. The default watchdog limit of 4,096 cycles per MB times out QP 10 I pictures (about 3,800 bins per MB).
