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
- Cross-lane instructions executed today, in every form at every SEW and LMUL: `vrgather.vv/.vx/.vi` and `vrgatherei16` (indices past VLMAX give zero), `vslideup`, `vslidedown`, `vslide1up`, `vslide1down`, `vcompress`, every integer reduction including `vwredsum(u)` (a destination inside the source group is read from the pre-instruction map), `vcpop.m` and `vfirst.m` with their scalar results on the response port, `vmsbf`, `vmsif`, `vmsof`, `viota`, and the whole-register moves `vmv<nr>r.v` (legal with `vill` set). The issue unit streams each cross-lane micro-op's registers over the operand network into its engine and writes the engine's result back through reserved bank write slots.
- Every other Zve64x instruction is decoded and raises an illegal-instruction trap until its unit is connected (see Known issues).
- Precise traps for illegal instructions and for MMU page and access faults, with vstart and tval, per-instruction fault handling, squash of younger work and map restore, fault-only-first trimming, and a trap epoch on the dispatch port.
- Memory ordering by byte mask against undrained stores, stores that never overtake older loads, store drain after commit at a line per cycle, and the line buffer's read/write ordering rules, model-checked with Rumur (`make model`, a message model and a cycle model of the lookup pipeline).
- The reuse-managed line buffer: touch bitmaps, temporal bits (a line with no detection-table record becomes temporal at its second access in the tour, and a line the table marks temporal is installed temporal), a 32-entry detection table, aging of temporal lines, store hits counted as accesses, no-allocate delivery of lines predicted nontemporal, and a four-entry wait buffer so a waiting load never holds back later ones.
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

`make test` builds the test programs in `dv/tests/cases` with `riscv64-unknown-elf-gcc` into `tests/`, runs Spike at the build's VLEN to produce each commit log, builds `kok_sim` and every unit testbench, and runs them in parallel up to the cores present. `.ci/run` installs the Debian and PyPI packages it needs, runs `make lint test elab` for both builds and then `make mutants BUILD=small`. `make coverage` and `make formal` run outside CI (see the flow document). `make pnr` does not exist yet.

## Measured results

Targets come from the requirements. Every figure names the make target that measured it, at 40-cycle memory latency unless stated.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Two dependent LMUL=8, SEW=64 `vadd.vv`, first issue to last group written | 26 cycles | 21 cycles on both builds at the top level (27 from the first dispatch to idle, for information), 22 cycles in the execution-cluster testbench | `make test` (`chaining`, `unit-exec`) |
| Hot-table hit rate from the second pass, at the line buffer's own port | 90% | 100% on both builds in every hot-table test, including whole gathers as the top-level program issues them (seed 1) | `make test` (`unit-lbuf`) |
| Hot-table hit rate from the second pass, top level | 90% | 100% from an empty buffer and 100% from old temporal lines on both builds (seed 1), up from 0.2% and 0.1% on the large build before the fresh-line and table-temporal rules | `make test` (`hot_table`) |
| Random 64-bit gather over 1 MB, 2 MB pages | 0.85 elements per cycle (small 0.21) | small 0.234, large 0.657 (missed) | `make test` (`gather_rate`, region 20) |
| The same with 4 KB pages, for information | none | small 0.115, large 0.125 | `make test` (`gather_rate`, region 21) |
| Integer axpy (`vle64`, `vle64`, `vmacc`, `vse64`) | 80% of the read-port bound | large 81.1%, small 47.3% (missed) | `make test` (`axpy`) |
| Unit-stride load and store rates in the load-store unit | one line per cycle each (small: one beat) | 1.000 and 1.000 lines per cycle large (before the segment work, not re-run), 0.250 and 0.251 small | `make test` (`unit-vlsu`) |
| Cells and setup slack at 450 MHz, ASAP7 slow corner, before placement, per unit of the small build | 0 ps or more | `kok_rob` 22,140 cells +560 ps, `kok_rename` 14,383 +360 ps, `kok_sequencer` 5,801 +672 ps, `kok_lane` 126,518 cells −47 ps (missed), `kok_xlu` before its engines were connected 1,927 +833 ps | `make synth BUILD=small SYNTH_TOP=<unit>` |
| Whole-design cells and setup slack, both builds | 0 ps or more | not measured, the runs did not finish (see Known issues) | `make synth` |
| `.ci/run` wall time | 10 minutes aimed for lint, test and elaboration, under 75 minutes on two cores | final code on 8 cores from an empty cache: large build 19 min 19 s, small build 5 min 39 s, mutants 10 min 49 s (28 killed, one waived) (the small build and mutants were rerun in the same clone after the disk filled, see the flow document). On two cores under heavy load from other jobs, the small build took 45 min 9 s and the large build 71 min 30 s before it failed for lack of memory | `.ci/run` |

`make test` runs every unit testbench, the reference model's self-test, and 118 top-level program runs per build against Spike and the reference model, with AXI latency, backpressure, response stalls, out-of-order return, error injection, MMU flushes, invalidates and resets in mid-traffic. Every run passes except those in `dv/tests/known_failing.list`, each listed there with its reason. `make mutants BUILD=small` runs the mutant table (`dv/mutants/mutants.tsv`): 28 rows killed and one waived with its reason. Three rows left the table because their lines were rewritten, and one later draw added two, so it holds 29 rows. `make model` checks the ordering rules with Rumur and catches each of its nine deliberate test bugs.

## Known issues

One list holds failing tests, missed or unmeasured targets, features not yet built and weaknesses found so far.

Features not yet built:
- Segment stores in the load-store unit. Segment loads are built and pass `unit-vlsu` at every field count, but the segment class stays off in the sequencer until stores pass, so programs that use segments still trap. Four segment-store cases of `unit-vlsu` are listed as failing in the testbench (the drain can stop, some writes carry wrong bytes, and a store crossing into an unmapped page in mid-segment reports no fault).
- Widening and narrowing forms (`vwadd*`, `vwsub*`, `vwmul*`, `vwmacc*`, `vnsrl`, `vnsra`, `vnclip*`). The lane datapaths compute them and the spread stage of the operand network is built, but the second spread operand, the late start of masked two-source spreads and the narrowing pack are not.
- `vzext` and `vsext` are built and pass `extend` and `rgen_extend_*` on the small build, but their class stays off until the large build has run them.
- Load data written back out of order across micro-ops. The load-store unit merges lines as they arrive within a micro-op but still writes back in micro-op order.
- The `pnr` target. `make coverage` and `make formal` exist but run outside CI. No coverage figure has been measured (the one instrumented run hit its build limit on a loaded machine), and `make formal BUILD=small` passes six of its seven checks (the FIFO and MSHR proofs, the MSHR proof bounded at depth 16); the seventh, a deliberate test bug, ended in a tool error. There is no rename or progress proof yet.

Failing tests, listed in `dv/tests/known_failing.list`:
- Programs that use segment accesses or widening and narrowing forms (`strided`, `gather`, `segment`, `segment_forms`, `segment_page`, `fof`, `trap_resume`, `gather_masked`, `straddle`, `rmem_1` to `rmem_4`, `fixed_point`, `rgen_fixed_*`, `widen_narrow`, `widen_all`, `rgen_widen_*`, `vxsat_read`), and the extension programs (`extend`, `rgen_extend_*`) while their class is off. Their other instructions are covered only where another program uses them.
- `axpy` on the small build: it runs correctly but misses its figure, and the harness fails a run whose figure is missed.
- In `unit-vlsu`, the four segment-store cases, and on the large build `segment_load_fault_in_mid_segment`, whose data and traps pass but whose traffic never needs a page probe on that build.

Targets not yet met or not measured:
- axpy reaches 47.3% of the read-port bound on the small build, where every 64-byte line is read twice by unit-stride loads, because a register is half a line. The load-store unit should let the next micro-op of the instruction take the shared line without a second request.
- The large build's random gather reaches 0.657 elements per cycle against 0.85. A fill whose two preselected victims are both busy waits a cycle, and in a stream of fills the next first choice is usually the line just taken, so fills install about two lines in three cycles.
- Whole-design synthesis and timing of both builds. `make synth BUILD=small` was killed for lack of memory at 7.0 GB after 58 minutes, and the large run was stopped after 70 minutes in coarse synthesis, both on a machine shared with other jobs. Units were synthesized alone instead (see Measured results), so no path between units is timed. The lane fails setup by 47 ps on the path from the mask fragment port through the first integer pipe's carry chain into its W-stage result. The flow's own memory limit is restored for `make synth`. The small build's memory inference found no array over 4,096 bits outside the macro wrappers, and the large build has not been checked by a run.
- The cells of one small-build lane after the SIMD datapath rewrite are 126,518 against 74,079 before it, but the lane gained the multiply-accumulate and divide pipes in between, so the two figures do not measure the rewrite alone.
- CI time. The two-core figure above was taken with the other six cores fully loaded and the kernel swapping, and the large build's `kok_sim` hit its build limit, so the two-core time of the whole script is not known and may exceed CI's limit of 120 minutes. The 10-minute aim for lint, test and elaboration is not met on 8 cores either.
- The mutant table holds 29 rows, not 30, until a later draw adds one.

Weaknesses:
- Each cross-lane engine holds one micro-op and returns one result at a time, so a whole-register move runs at about one register per ten cycles (`vmv8r.v` about 80 cycles). `vmv.x.s` takes about 7 cycles from select to its result, up from 3. Squashed cross-lane work drains instead of being dropped, and no assertion bounds the wait of a stream beat or result write.
- Extensions run only in the ALU pipe, at most one every other cycle, and the timing of the spread stage is not measured.
- A fresh line touched by two requests of one stream, such as a gather of consecutive elements, becomes temporal although it never returns, and leaves the temporal set only by aging.
- Segment loads read their index registers again for every field. The load-store unit now enters an index register at any byte offset and keeps four element slots per element, which only `unit-vlsu` has exercised outside segments, besides the top-level memory programs.
- The multiply queue is in order, so a divide holds back multiplies behind it for up to about 150 cycles, and divides are not flushed on a squash (they finish and then free their registers). The queue holds eight micro-ops, which widens the busy-register OR of the issue unit, and that path is not timed.
- The issue unit's starvation assertion `a_oldest_leaves` allows 24 cycles, up from 16, since the bank slot table grew from 6 to 10 offsets.
- A fully masked indexed micro-op still reads its index registers, and a fully masked unit-stride instruction takes about 17 cycles.
- A store hit and a load hit in one cycle cost the store a cycle.
- The every-line-pinned condition cannot be reached from the ports, so its no-allocate delivery is covered by an assertion only.
- The lookup-pipeline model leaves out the second victim choice (its state space did not finish) and does not check starvation.
- The RAM wrapper model returns the old word on a read of the word written in the same cycle, which the macros' liberty views do not state, and no assertion covers that collision.
- The sequencer has a test-only parameter, `ALL_CLASSES`, that passes every legal instruction so the decode of classes not yet enabled can be tested.
- The lane datapath reference package was written from RVV 1.0 by the same designer as the datapaths, so a mistake in the spread and pack conventions they share would not show. Top-level programs check the same operations against Spike.
- The harness waits for every older vector memory instruction before a scalar store, not only overlapping ones. By default it also dispatches instructions that use a scalar result before the response arrives, taking the value from Spike's log; `--scalar-wait` models a core that waits.
