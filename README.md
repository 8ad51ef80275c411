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
| Physical vector registers | 64 | 48 |
| Reorder buffer | 32 micro-ops | 32 micro-ops |
| AXI data width | 512 | 128 |
| Read IDs | 48 | 16 |
| Line buffer | 32 lines | 8 lines |

## Features

- The full block at its final unit boundaries on both builds: decode and sequencer, rename with checkpoints, a 32-entry reorder buffer with two commits per cycle, issue queues with chaining, lanes with four 2R1W banks each, the cross-lane unit, the load-store unit with a 16-entry micro-TLB, and the line buffer with its AXI4 master.
- Executed today: unit-stride `vle8/16/32/64.v` and `vse8/16/32/64.v` (masked or not, misaligned bases, elements straddling lines and pages), `vadd`, `vsub`, `vrsub`, `vand`, `vor`, `vxor`, `vsll`, `vsrl`, `vsra`, `vminu`, `vmin`, `vmaxu`, `vmax`, `vmerge`, `vmv.v.*` in every form at every SEW and LMUL, and `vmv.x.s`. Every other Zve64x instruction is decoded and raises an illegal-instruction trap until its unit is built.
- Precise traps for illegal instructions and for MMU page and access faults on unit-stride accesses, with vstart and tval, squash of younger work and map restore, and a trap epoch on the dispatch port.
- Memory ordering by byte mask against undrained stores, stores that never overtake older loads, store drain after commit, and the line buffer's read/write ordering rules, model-checked with Rumur (`make model`).
- AXI read and write error handling, the invalidate port, the status port with load and store pending flags, 16 counters and the line buffer trace port.
- Register file zeroing after reset, with no port accepting a transfer before it ends.

## Using it

The interface is specified in `doc/interface.rst`, the microarchitecture in `doc/microarchitecture.rst`, and the flow in `doc/flow.rst`. Software sees the counter indices, response kinds and cause codes through `sw/kok_vpu.h`.

```
make lint test elab BUILD=large
make test BUILD=small SEED=11
./build/large/kok_sim --elf tests/sew_lmul.elf --commits tests/sew_lmul.commits --l2-latency 40 --backpressure 0.2 --seed 3
```

`make test` builds the test programs in `dv/tests/cases` with `riscv64-unknown-elf-gcc` into `tests/`, runs Spike at the build's VLEN to produce each commit log, builds `kok_sim` and every unit testbench, and runs them. `.ci/run` installs the Debian and PyPI packages it needs and runs `make lint test elab` for both builds.

## Measured results

All figures below were measured by the make target named with them. Targets come from the requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Two dependent LMUL=8, SEW=64 `vadd.vv`, first issue to last group written | 26 cycles | 21 cycles on both builds, in the execution-cluster testbench | `make test` (`unit-exec`) |
| Hot-table hit rate from the second pass, at the line buffer's own port | 90% | 98.5% large, 99.7% small (seed 1) | `make test` (`unit-lbuf`) |
| Integer axpy at 40-cycle latency | 80% of the read-port bound | not measured, `vmacc` is not built | |
| Random 64-bit gather over 1 MB at 40-cycle latency | 0.85 elements per cycle (small 0.21) | not measured, indexed loads are not built | |
| Setup slack at 450 MHz, ASAP7 slow corner, before placement, small build | 0 ps or more | +77 ps, 543,017 cells, on the RTL before the last three integration fixes | `make synth BUILD=small` |
| Same, large build | 0 ps or more | not measured, the run takes over an hour and was not completed | `make synth BUILD=large` |

`make test` runs every unit testbench, the reference model's self-test and 27 top-level program runs per build against Spike and the reference model, with AXI latency, backpressure, out-of-order return, error injection and a reset in mid-traffic. All of them pass on both builds, and the top-level runs were also repeated with seed 7. `make mutants BUILD=small` kills 28 of the 30 drawn mutants and two are waived with their reasons (`dv/mutants/mutants.tsv`). `make model` checks the ordering rules with Rumur and catches each of its four deliberate test bugs.

## Known issues

One list holds failing tests, missed or unmeasured targets, features not yet built and weaknesses found so far. No test is currently listed as failing in `dv/tests/known_failing.list`.

Features not yet built:
- Strided, indexed (gather and scatter), segment, whole-register, mask and fault-only-first loads and stores. They trap as unimplemented, so review row 13 (whole-register accesses with vill set) is not covered yet. The trimming of fault-only-first loads is built in the load-store unit and the reorder buffer but cannot be reached yet.
- The multiply-accumulate pipe, the divider, compares, carry operations, `vid`, mask logic, widening and narrowing forms and every fixed-point operation. The multiply queue never accepts.
- The cross-lane permutations, reductions, `vcpop.m`, `vfirst.m` and the mask prefix operations.
- Aging of temporal lines in the line buffer (review row 22).
- The second Rumur model, of the line buffer's lookup pipeline cycle by cycle.
- The `coverage`, `formal` and `pnr` targets. The RAM wrappers above 4,096 bits are synthesized as flops, not mapped to macros, so `make synth` figures are a pre-layout estimate.

Targets not yet met or not measured:
- axpy and gather throughput, which need the missing instructions.
- The chaining and hot-table figures are measured in unit testbenches, not yet with top-level programs.
- Timing of the large build, and hold, fast-corner and post-layout timing of either build. The worst small-build path runs from the load-store unit through the issue unit into a lane bank read in one cycle, with 77 ps to spare before wires, and is likely to fail after placement.
- CI takes about 24 minutes on an 8-core machine for lint, tests and elaboration of both builds and the mutants, against the 10-minute aim, mostly in Verilator builds. A 2-core machine will take several times longer.
- Two mutants are waived rather than killed: one argued equivalent but not proved with eqy, and one on the segment field counter, which no test can reach until segment accesses are built.

Weaknesses:
- The line buffer looks up loads in order, so a load waiting for a write of its line holds back later loads, bypass loads included.
- The line buffer's trace port can lose an allocation or hit event when events collide (the counters stay exact), and stores do not set touch bits.
- When no victim is usable, a fill waits a cycle for one instead of delivering without allocating. Its requests have already been answered, so only the read ID stays busy.
- The load-store unit re-reads `v0` for every masked micro-op, drains about two lines per four cycles and writes load data back in order, which limits throughput.
- The sequencer names one register per source, so indexed accesses with a wider index group and whole-group permutations need a micro-op format change.
- The register conservation assertion is skipped in the one cycle that writes a restored map.
- The harness waits for every older vector memory instruction before a scalar store, not only overlapping ones.
