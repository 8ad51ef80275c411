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


- The full block at its final unit boundaries on both builds: decode and sequencer, rename with checkpoints, a 32-entry reorder buffer with two commits per cycle, issue queues with chaining and a registered boundary to the lanes, lanes with four 2R1W banks each, the cross-lane unit, the load-store unit with a 16-entry micro-TLB, and the line buffer with its AXI4 master.
- Memory instructions executed today, masked or not, at every EEW: unit-stride, strided (zero and negative strides), indexed ordered and unordered with index EEW 8 to 64 and any index EMUL (gathers and scatters), whole-register (legal with `vill` set), `vlm.v`/`vsm.v` and fault-only-first loads, and the segment forms of the unit-stride, fault-only-first, strided and indexed accesses at every field count (loads walk elements in segment order, and segment stores commit and drain in element ranges that fit half the store queue). Elements that straddle a line or a page are split, a fully masked access touches no memory, and indexed stores are performed in element order. Strided and indexed accesses generate four element addresses per cycle on the large build and one on the small build.
- Arithmetic executed today, in every form at every SEW and LMUL: `vadd`, `vsub`, `vrsub`, logic, shifts, min and max, `vmerge`, `vmv.v.*`, `vadc`, `vsbc`, `vmadc`, `vmsbc`, every compare (mask results built as a renamed chain), the mask logical ops, `vid`, `vmv.s.x`, `vmv.x.s`, the saturating, averaging and scaling ops with all four rounding modes and `vxsat`, `vmul`, `vmulh*`, `vmacc`, `vnmsac`, `vmadd`, `vnmsub`, `vsmul`, `vdiv`, `vdivu`, `vrem`, `vremu`, the widening adds and subtracts `vwadd(u)` and `vwsub(u)` in their `.vv`, `.vx`, `.wv` and `.wx` forms, the widening multiplies and multiply-adds `vwmul(u, su)` and `vwmacc(u, su, us)`, and `vzext`/`vsext` with every factor. Narrow sources reach the pipes through the spread stage of the operand network, which takes two operands and serves both integer pipes and the multiply pipe. The lanes have one SIMD adder and one shifter per pipe, a three-stage multiply-accumulate pipe built from 17x17 multipliers, and an iterative divider with a fixed latency per SEW.
- Cross-lane instructions executed today, in every form at every SEW and LMUL: `vrgather.vv/.vx/.vi` and `vrgatherei16` (indices past VLMAX give zero), `vslideup`, `vslidedown`, `vslide1up`, `vslide1down`, `vcompress`, every integer reduction including `vwredsum(u)` (a destination inside the source group is read from the pre-instruction map), `vcpop.m` and `vfirst.m` with their scalar results on the response port, `vmsbf`, `vmsif`, `vmsof`, `viota`, and the whole-register moves `vmv<nr>r.v` (legal with `vill` set). The issue unit streams each cross-lane micro-op's registers over the operand network into its engine and writes the engine's result back through reserved bank write slots.
- The narrowing shifts and clips (`vnsrl`, `vnsra`, `vnclipu`, `vnclip`) are decoded and raise an illegal-instruction trap until they are built (see Known issues).
- Precise traps for illegal instructions and for MMU page and access faults, with vstart and tval, per-instruction fault handling, squash of younger work and map restore, fault-only-first trimming, and a trap epoch on the dispatch port.
- Memory ordering by byte mask against undrained stores, stores that never overtake older loads, store drain after commit at a line per cycle, and the line buffer's read/write ordering rules, model-checked with Rumur (`make model`, a message model and a cycle model of the lookup pipeline).
- The reuse-managed line buffer: touch bitmaps, temporal bits (a line with no detection-table record becomes temporal at its second access in the tour, and a line the table marks temporal is installed temporal), a 32-entry detection table, aging of temporal lines, store hits counted as accesses, no-allocate delivery of lines predicted nontemporal, three ranked victim choices so that back-to-back fills never wait for a line just taken, and a four-entry wait buffer so a waiting load never holds back later ones.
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

`make test` builds the test programs in `dv/tests/cases` with `riscv64-unknown-elf-gcc` into `tests/`, runs Spike at the build's VLEN to produce each commit log, builds `kok_sim` and every unit testbench, and runs them in parallel up to the cores present (at most one job per 2 GB of free memory). `.ci/run` installs the Debian and PyPI packages it needs, runs `make lint test elab BUILD=large`, then `make lint elab coverage BUILD=small` (the coverage target runs the small build's tests once, instrumented, and gives the test verdict), `make mutants BUILD=small` and `make formal BUILD=small`. `make soak` (longer testbench runs and the lines of `dv/tests/soak.list`), `make model` and the large build's coverage run before a release, outside CI (see the flow document). `make pnr` does not exist yet.

## Measured results

Targets come from the requirements. Every figure names the make target that measured it, at 40-cycle memory latency unless stated.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Two dependent LMUL=8, SEW=64 `vadd.vv`, first issue to last group written | 26 cycles | 21 cycles on both builds at the top level (27 from the first dispatch to idle, for information), 22 cycles in the execution-cluster testbench | `make test` (`chaining`, `unit-exec`) |
| Hot-table hit rate from the second pass, at the line buffer's own port | 90% | 100% on both builds in every hot-table test, including whole gathers as the top-level program issues them (seed 1) | `make test` (`unit-lbuf`) |
| Hot-table hit rate from the second pass, top level | 90% | 100% from an empty buffer and 100% from old temporal lines on both builds (seed 1) | `make test` (`hot_table`) |
| Random 64-bit gather over 1 MB, 2 MB pages | 0.85 elements per cycle (small 0.21) | large 0.861, small 0.232 (seed 1) | `make test` (`gather_rate`, region 20) |
| The same with 4 KB pages, for information | none | large 0.125, small 0.115 | `make test` (`gather_rate`, region 21) |
| Integer axpy (`vle64`, `vle64`, `vmacc`, `vse64`) | 80% of the read-port bound | large 81.1%, small 47.3% (missed) | `make test` (`axpy`) |
| Unit-stride load and store rates in the load-store unit | one line per cycle each (small: one beat, 0.25 lines) | large 1.000 and 1.000 lines per cycle, small 0.250 and 0.251 | `make test` (`unit-vlsu`) |
| Cells and setup slack at 450 MHz, ASAP7 slow corner, before placement, per unit | 0 ps or more | large `kok_lane` 149,064 cells, −199 ps (missed; +183 ps on paths that start at a flop), large `kok_issue` 109,254 cells, +132 ps. On the RTL of the previous landing (small build): `kok_rob` 22,140 cells +560 ps, `kok_rename` 14,383 +360 ps, `kok_sequencer` 5,801 +672 ps, `kok_lane` 129,057 cells −125 ps | `make synth BUILD=<build> SYNTH_TOP=<unit>` |
| Whole-design cells and setup slack, both builds | 0 ps or more | not measured (see Known issues) | `make synth` |
| Line and branch coverage, small build | 90% each, and every cover point | 96.3% of lines and 98.5% of branches, 14 of 15 cover points (`c_trace_every_slot` cannot be hit, see Known issues) | `make coverage BUILD=small` |
| Line and branch coverage, large build | the same | not measured | `make coverage BUILD=large` |
| `.ci/run` time | under 75 minutes pinned to two cores, half an hour aimed for on 8 cores | not measured on this code. The small build's CI step used 45.7 processor minutes (`make lint elab coverage BUILD=small`, two jobs, empty `ccache`), and the whole script is estimated at about 134 processor minutes (see the flow document) | `.ci/run` |

`make test` runs the unit testbenches, the reference model's self-test, and the top-level program runs of `dv/tests/tests.list` against Spike and the reference model: 153 runs on the small build, and 99 on the large build, which keeps one configuration of each program and runs the other 54 in `make soak`. Eight more runs are in `make soak` on both builds. The runs use AXI latency, backpressure, response stalls, out-of-order return, error injection, MMU flushes, invalidates and resets in mid-traffic. Every run passes except those in `dv/tests/known_failing.list`, each listed there with its reason. `make mutants BUILD=small` runs the mutant table (`dv/mutants/mutants.tsv`) of 30 rows: 28 killed and two waived, each with its reason. `make formal BUILD=small` passes its nine checks: the FIFO proof (unbounded), the MSHR proof (bounded at depth 16), their cover runs, the FIFO harness in Verilator, and three deliberate test bugs, each written into a copy of a design file and caught. `make model` checks the ordering rules with Rumur and catches each of its ten deliberate test bugs.

## Known issues

One list holds failing tests, missed or unmeasured targets, features not yet built and weaknesses found so far.

Features not yet built:
- Load data written back out of order across micro-ops, and a single request for a line that consecutive unit-stride registers share. Both were built and passed `unit-vlsu` and the memory programs of their own tree, but they were backed out of this landing because, together with segment accesses and the other changes, the `gather` program hung on the small build (no response for 200,000 cycles, after about 2,670 instructions). The load-store unit still writes load data back in micro-op order.
- The narrowing shifts and clips (`vnsrl`, `vnsra`, `vnclipu`, `vnclip`). The lane datapaths compute them, but the four-beat micro-op that reads two source registers and the pack of the results are not built, so `ENABLE_NARROW` is off and they trap.
- The `pnr` target. There is no rename or progress proof in `make formal`.

Failing tests, listed in `dv/tests/known_failing.list`:
- Programs that use narrowing shifts or clips (`widen_narrow`, `widen_all`, `rgen_widen_*`, `fixed_point`, `rgen_fixed_*`, `vxsat_read`). Their other instructions are covered by `widen_forms`, `fixed_single` and `rgen_saturate_*`.
- `axpy` on the small build: it runs correctly but misses its figure, and the harness fails a run whose figure is missed.

Targets not yet met or not measured:
- axpy reaches 47.3% of the read-port bound on the small build, where a register is half a 64-byte line and unit-stride loads read every line twice. With the line sharing described above it reached 72.5%, and rename then waited for a free physical register in about a quarter of the cycles.
- Synthesis. Neither build has been synthesized whole: the small run was stopped after 33 minutes at 13.2 GB, before technology mapping, on a machine whose memory was exhausted, and the large run was not started. Units were synthesized alone instead, and only the lane and the issue unit on the current RTL. The large `kok_vlsu` and `kok_lbuf` runs were stopped in mapping after 55 minutes, so the MSHR and tag CAMs, victim ranking, the micro-TLB and the new load queue paths are not timed, nor the widening logic of the issue unit and the spread stage.
- `make synth BUILD=large` cannot pass the flow's memory check today. The segment store images in `kok_vlsu_stq` (eight fields of two 512-bit beats) are inferred as one 8 x 1,024-bit memory, over the 4,096-bit limit, because the send stage reads every field at once. The small build's 2,048 bits pass.
- The lane fails setup on paths from the spread stage's ports into the fixed-point result register: −199 ps on the large build (`spread_valid`) and −100 ps (`spread_b`). In the block they start at flops of `kok_xlu_spread`, and a lane-local select decoded from the command is the planned fix. The earlier −47 ps path from the mask fragment port now has +521 ps.
- Three paths cross three units in one cycle, which the requirements forbid: the reorder buffer's squash through the issue unit's write grant into the cross-lane unit, the cross-lane unit's busy flag through the issue unit's busy register check into rename, and the ready signals of the reorder buffer and issue unit through rename's fire into the reorder buffer, issue unit and sequencer. Outputs that are not driven from a flop or one short level of logic are listed in the microarchitecture document.
- Hold and the fast corner are not measured.
- The cover point `c_trace_every_slot` (four line-buffer trace events in one cycle) cannot be hit. `kok_lbuf` holds a store hit back in any cycle that takes a load hit, so at most three trace slots are valid at once. It is listed in `dv/coverage/known_missed.list` and does not fail `make coverage`. The large build's coverage is not measured.
- CI time. `.ci/run` has not been timed on this code, on two cores or on eight. Only the small build's step was measured, at 45.7 processor minutes. The large build's step, the mutants and the proofs are estimated at about 88 processor minutes together, so the whole script should need about 67 minutes of two fully used cores. That is under the 75-minute limit if the estimate holds, but over the 115 processor minutes planned for headroom. The mutant builds recompile about half of a large testbench, because Verilator groups a testbench into two evaluation and two set-up compile units.

Weaknesses:
- The mutant rows M005 and M033 are waived on reasoning, not proved equivalent with eqy or mcy, and the two waivers allowed are used up.
- Segment stores drain one micro-op at a time through one buffer of eight register images and walk one element part per cycle.
- The line buffer keeps at least 7 of its 32 lines nontemporal while misses stream, so a hot table of more than 24 lines loses lines. The value 7 was chosen by reasoning. A fill still waits a cycle when both choices are busy or held. The lookup-pipeline model leaves out the nontemporal minimum and the one-cycle hold, and does not check starvation.
- Each cross-lane engine holds one micro-op and returns one result at a time, so a whole-register move runs at about one register per ten cycles (`vmv8r.v` about 80 cycles). `vmv.x.s` takes about 7 cycles from select to its result, up from 3. Squashed cross-lane work drains instead of being dropped, and no assertion bounds the wait of a stream beat or result write.
- Extensions run only in the ALU pipe, at most one every other cycle, and the timing of the spread stage is not measured.
- A fresh line touched by two requests of one stream, such as a gather of consecutive elements, becomes temporal although it never returns, and leaves the temporal set only by aging.
- Segment loads read their index registers again for every field. The load-store unit now enters an index register at any byte offset and keeps four element slots per element, which only `unit-vlsu` has exercised outside segments, besides the top-level memory programs.
- The multiply queue is in order, so a divide holds back multiplies behind it for up to about 150 cycles, and divides are not flushed on a squash (they finish and then free their registers). The queue holds eight micro-ops, which widens the busy-register OR of the issue unit, and that path is not timed.
- The issue unit's starvation assertion `a_oldest_leaves` allows 24 cycles, up from 16, since the bank slot table grew from 6 to 10 offsets.
- A fully masked indexed micro-op still reads its index registers, and a fully masked unit-stride instruction takes about 17 cycles.
- A store hit and a load hit in one cycle cost the store a cycle.
- The every-line-pinned condition cannot be reached from the ports, so its no-allocate delivery is covered by an assertion only.
- The RAM wrapper model returns the old word on a read of the word written in the same cycle, which the macros' liberty views do not state, and no assertion covers that collision.
- The sequencer has a test-only parameter, `ALL_CLASSES`, that passes every legal instruction so the decode of classes not yet enabled can be tested.
- The lane datapath reference package was written from RVV 1.0 by the same designer as the datapaths, so a mistake in the spread and pack conventions they share would not show. Top-level programs check the same operations against Spike.
- The harness waits for every older vector memory instruction before a scalar store, not only overlapping ones. By default it also dispatches instructions that use a scalar result before the response arrives, taking the value from Spike's log; `--scalar-wait` models a core that waits.
