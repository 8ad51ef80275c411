# Kokanee-VPU

Kokanee is an out-of-order RISC-V vector unit for RVV 1.0 with the Zve64x subset (integer and fixed-point). It sits beside a scalar core in a storage and network DPU, takes each vector instruction with its scalar operands and vector CSRs on a dispatch port, and answers with one response per instruction in order. Memory is reached through one AXI4 master and a small reuse-managed line buffer that serves gathers.

```
                 dispatch                               response
                    |                                      ^
          +---------v---------+   micro-ops   +--------+   |
          |  decode and       +-------------->| rename +---+-------------+
          |  sequencer        |               +---+----+   |             |
          +-------------------+                   |    +---+-----------+ |
                                                  |    | reorder buffer| |
                      +---------------------------v-+  | and traps     | |
                      |  issue: arithmetic, multiply, | +--------------+ |
                      |  cross-lane, memory queues    |<-----------------+
                      +--+-----------+-----------+---+
                         |           |           |
              +----------v---+  +----v------+  +-v---------------+   MMU
              | lanes x8/x2  |<>| cross-lane|  | load-store unit +<-------->
              | 4 banks each |  | unit      |  | micro-TLB, LSQ  |
              | ALU, fixed pt|  +-----------+  +-------+---------+
              +--------------+                         |
                                               +-------v---------+  invalidate
                                               | line buffer and +<-----------
                                               | AXI4 master     +-----------> AXI4
                                               +-----------------+
```

| | Large | Small |
|---|---|---|
| VLEN | 1024 | 256 |
| Lanes (64 bits each) | 8 | 2 |
| Physical vector registers | 64 | 48 (the requirements give 40, see the design review) |
| Reorder buffer | 32 micro-ops | 32 micro-ops |
| AXI data width | 512 | 128 |
| Read IDs | 48 | 16 |
| Line buffer | 32 lines | 8 lines |

## Features

- The full block at its final unit boundaries on both builds: decode and sequencer, rename with checkpoints, a 32-entry reorder buffer with two commits per cycle, issue queues with chaining and a registered boundary to the lanes, lanes with four 2R1W banks each, the cross-lane unit, the load-store unit with a 16-entry micro-TLB, and the line buffer with its AXI4 master.
- Memory instructions executed today, masked or not, at every EEW: unit-stride, strided (zero and negative strides), indexed ordered and unordered with index EEW 8 to 64 and any index EMUL (gathers and scatters), whole-register (legal with `vill` set), `vlm.v`/`vsm.v` and fault-only-first loads, all with one field. Elements that straddle a line or a page are split, a fully masked access touches no memory, and indexed stores are performed in element order. Strided and indexed accesses generate four element addresses per cycle on the large build and one on the small build.
- Arithmetic executed today, in every form at every SEW and LMUL: `vadd`, `vsub`, `vrsub`, logic, shifts, min and max, `vmerge`, `vmv.v.*`, `vadc`, `vsbc`, `vmadc`, `vmsbc`, every compare (mask results built as a renamed chain), the mask logical ops, `vid`, `vmv.s.x`, `vmv.x.s`, the saturating, averaging and scaling ops with all four rounding modes and `vxsat`, `vmul`, `vmulh*`, `vmacc`, `vnmsac`, `vmadd`, `vnmsub`, `vsmul`, and `vdiv`, `vdivu`, `vrem`, `vremu`. The lanes have one SIMD adder and one shifter per pipe, a three-stage multiply-accumulate pipe built from 17x17 multipliers, and an iterative divider with a fixed latency per SEW.
- Every other Zve64x instruction is decoded and raises an illegal-instruction trap until its unit is connected (see Known issues).
- Precise traps for illegal instructions and for MMU page and access faults, with vstart and tval, per-instruction fault handling, squash of younger work and map restore, fault-only-first trimming, and a trap epoch on the dispatch port.
- Memory ordering by byte mask against undrained stores, stores that never overtake older loads, store drain after commit at a line per cycle, and the line buffer's read/write ordering rules, model-checked with Rumur (`make model`, a message model and a cycle model of the lookup pipeline).
- The reuse-managed line buffer: touch bitmaps, temporal bits, a 32-entry detection table, aging of temporal lines, store hits counted as accesses, no-allocate delivery of lines predicted nontemporal, and a four-entry wait buffer so a waiting load never holds back later ones.
- AXI read and write error handling, the invalidate port, the status port with load and store pending flags, 16 counters and a four-slot trace port that never drops an event.
- RAM wrappers that map every array above 4,096 bits onto the ASAP7 fakeregfile macros, with simulation models that behave as the macros do.
- Register file zeroing after reset, with no port accepting a transfer before it ends.

## Using it

The interface is specified in `doc/interface.rst`, the microarchitecture in `doc/microarchitecture.rst`, the verification in `doc/verification.rst`, the flow in `doc/flow.rst` and the design review in `doc/design_review.rst`. Software sees the counter indices, response kinds, cause codes and trace format through `sw/kok_vpu.h`.

```
make lint test elab BUILD=large
make test BUILD=small SEED=11
./build/large/kok_sim --elf tests/hash_probe.elf --commits tests/hash_probe.commits --l2-latency 40 --backpressure 0.2 --seed 3
make synth BUILD=small SYNTH_TOP=kok_lane
```

`make test` builds the test programs in `dv/tests/cases` with `riscv64-unknown-elf-gcc` into `tests/`, runs Spike at the build's VLEN to produce each commit log, builds `kok_sim` and every unit testbench, and runs them in parallel up to the cores present. `.ci/run` installs the Debian and PyPI packages it needs, runs `make lint test elab` for both builds and then `make mutants BUILD=small`. `make pnr` does not exist yet.

## Measured results

Targets come from the requirements. Every figure names the make target that measured it, at 40-cycle memory latency unless stated.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Two dependent LMUL=8, SEW=64 `vadd.vv`, first issue to last group written | 26 cycles | 22 cycles on both builds, in the execution-cluster testbench | `make test` (`unit-exec`) |
| The same pair at the top level, first dispatch to idle (a longer span than the target's) | 26 cycles | 27 cycles on both builds, so the run is listed as failing | `make test` (`chaining`) |
| Hot-table hit rate from the second pass, at the line buffer's own port | 90% | 98.5% large, 100% small (seed 1) | `make test` (`unit-lbuf`) |
| Hot-table hit rate from the second pass, top level | 90% | small 100% from an empty buffer and 94.7% from old temporal lines (seed 1), large 0.2% and 0.1%, missed | `make test` (`hot_table`) |
| Random 64-bit gather over 1 MB, 2 MB pages | 0.85 elements per cycle (small 0.21) | small 0.234, large 0.655 (missed) | `make test` (`gather_rate`, region 20) |
| The same with 4 KB pages, for information | none | small 0.116, large 0.125 | `make test` (`gather_rate`, region 21) |
| Integer axpy (`vle64`, `vle64`, `vmacc`, `vse64`) | 80% of the read-port bound | small 44.4%, large 60.8% (missed) | `make test` (`axpy`) |
| Unit-stride load and store rates in the load-store unit | one line per cycle each (small: one beat) | 1.000 and 1.000 lines per cycle large, 0.250 and 0.251 small | `make test` (`unit-vlsu`) |
| Lane cells, small build, before the SIMD datapath rewrite | for information | 74,079 cells | `make synth BUILD=small SYNTH_TOP=kok_lane` |
| Setup slack at 450 MHz, ASAP7 slow corner, before placement | 0 ps or more | not measured on this RTL | `make synth` |
| `.ci/run` wall time (lint, test and elaboration of both builds, then the mutants) | 10 minutes aimed for lint, test and elaboration | 32 min 11 s in all on 8 cores from an empty cache on the final code (large build 16 min 37 s, small build 4 min 50 s, mutants 10 min 43 s). The whole run took about 26 minutes on 8 cores and 45.5 minutes on 2 cores on the code before the last merges, which added tests (see the flow document) | `.ci/run` |

`make test` runs every unit testbench, the reference model's self-test, and 96 top-level program runs per build against Spike and the reference model, with AXI latency, backpressure, out-of-order return, error injection, MMU flushes, invalidates and resets in mid-traffic. Every run passes except those in `dv/tests/known_failing.list`, each listed there with its reason. `make mutants BUILD=small` runs the mutant table (`dv/mutants/mutants.tsv`): 26 rows killed and two waived with their reasons. Two rows left the table because their lines were rewritten, so it holds 28 rows until a new draw adds two. `make model` checks the ordering rules with Rumur and catches each of its nine deliberate test bugs.

## Known issues

One list holds failing tests, missed or unmeasured targets, features not yet built and weaknesses found so far.

Features not yet built:
- Segment loads and stores in the load-store unit. The sequencer and reorder buffer handle their micro-ops and faults, but they trap as unimplemented, so every top-level program that uses one is listed as failing.
- Widening and narrowing forms (`vwadd*`, `vwsub*`, `vwmul*`, `vwmacc*`, `vnsrl`, `vnsra`, `vnclip*`) and `vzext`/`vsext`. The lane datapaths compute them, but the operand network does not yet spread or pack them.
- The cross-lane permutations, reductions, `vcpop.m`, `vfirst.m`, the mask prefix operations and the whole-register moves. Their engines (`kok_xlu_perm`, `kok_xlu_reduce`, `kok_xlu_maskops`) are built and pass `unit-xlu`, but the cross-lane unit does not connect them yet. Review rows 4 and 19 are therefore covered at the rename level only.
- The `coverage`, `formal` and `pnr` targets.

Failing tests, listed in `dv/tests/known_failing.list`:
- Programs that use segment accesses, widening and narrowing forms, slides, reductions or whole-register moves (`strided`, `gather`, `segment`, `fof`, `trap_resume`, `gather_masked`, `straddle`, `rmem_1` to `rmem_4`, `fixed_point`, `rgen_fixed_*`, `widen_narrow`, `rgen_widen_*`, `vxsat_read`, `reg_reuse`, `reduction_overlap`, `cross_lane`, `rgen_xlu_*`, `whole_move_vill`, `slide_pressure`). Their other instructions are covered only where another program uses them.
- `chaining`: the top-level span from the first dispatch to idle grew from 24 to 27 cycles when the issue unit gained its registered distribution stage. The requirement's span, first issue to last write, is 22 cycles in `unit-exec`.
- `axpy`: it runs correctly but misses its figure (see below), and the harness fails a run whose figure is missed.

Targets not yet met or not measured:
- axpy reaches 44.4% of the read-port bound on the small build and 60.8% on the large build. On the small build every 64-byte line is read twice by unit-stride loads, because a register is half a line, and load write-back is still in micro-op order.
- The hot-table target is missed on the large build by the top-level program. Each hot gather touches every hot word once, so a hot line becomes temporal only if a later gather hits it within the same tour. Between two hot gathers the sparse gather allocates 64 lines, twice the buffer. The trace of a hot line (seed 1) shows it allocated as nontemporal, evicted 31 allocations later in the middle of the next sparse gather, and then read without allocating because the detection table marks it nontemporal. On the small build the next hot gather arrives while the previous sparse fills are still outstanding, so hot lines are hit before they can be evicted. Meeting the target on the large build needs a change of the victim choice or of where lines with no history are placed, which is a change of the architecture that needs its own review.
- The large build's random gather reaches 0.655 elements per cycle against 0.85.
- Setup timing of either build on this RTL, and hold, fast-corner and post-layout timing. `make synth` was last run whole on the small build before this RTL (+77 ps, 543,017 cells). Separate probes found the cross-lane engines' decode nets and the slot checks of three issue picks in one cycle to be the likely failing paths. The memory limit of the flow stays raised for `make synth` until a synthesis run confirms that no array past it remains outside the macro wrappers.
- The 10-minute aim for lint, test and elaboration. The large build alone took 16 min 37 s on 8 cores from an empty cache. The whole `.ci/run` has not been timed on 2 cores since the last merges roughly tripled the top-level runs, so a 2-core machine may come close to CI's 120-minute limit.
- The mutant table holds 28 rows, not 30, until a new draw replaces the two rows whose lines are gone.

Weaknesses:
- The multiply queue is in order, so a divide holds back multiplies behind it for up to about 150 cycles, and divides are not flushed on a squash (they finish and then free their registers).
- The issue unit's starvation assertion `a_oldest_leaves` allows 24 cycles, up from 16, since the bank slot table grew from 6 to 10 offsets.
- A fully masked indexed micro-op still reads its index registers, and a fully masked unit-stride instruction takes about 17 cycles.
- When both preselected victims are busy, a fill waits a cycle (about 2.5% of fills in the large hot-table test). A store hit and a load hit in one cycle cost the store a cycle.
- The every-line-pinned condition cannot be reached from the ports, so its no-allocate delivery is covered by an assertion only.
- The lookup-pipeline model leaves out the second victim choice (its state space did not finish) and does not check starvation.
- The RAM wrapper model returns the old word on a read of the word written in the same cycle, which the macros' liberty views do not state, and no assertion covers that collision.
- The sequencer has a test-only parameter, `ALL_CLASSES`, that passes every legal instruction so the decode of classes not yet enabled can be tested.
- The lane datapath reference package was written from RVV 1.0 by the same designer as the datapaths, so a mistake in the spread and pack conventions they share would not show. Top-level programs check the same operations against Spike.
- The harness waits for every older vector memory instruction before a scalar store, not only overlapping ones.
