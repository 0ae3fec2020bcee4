# Simancas-NPU

Simancas-NPU is an integer transformer-encoder accelerator block for an
automotive cockpit SoC. It takes 8-bit activations and 4-bit weights, runs
layer programs that software places in a descriptor ring, and reports every
job with a completion record. A corrupted inference is reported and retried,
never returned silently. The RTL is Verilog-2005, with checkers in
SystemVerilog, for ASAP7 at 400 MHz. This tree is release 1.0, whose `ID`
register reads `0x534D4E10`, with the fixes described under Release 1.0.

```
   s_axil (32 bit)                                       m_axi (256 bit)
        |                                                      |
   +----+-----+    +-----------+    +-------------+    +-------+-------+
   | smn_regs |----| smn_cmdq  |----| smn_cmdproc |----|    smn_dma    |
   +----------+    +-----------+    | step window,|    | 32 rd, 32 wr, |
                                    | tile loops  |    | CRC-32        |
   +------------+                   +-+----+----+-+    +-------+-------+
   | smn_errmgr |  events, abort,     |    |    | row steps    |
   | fault log  |  write gate,  tiles |    |    +-----------+  |
   | rewrite    |  retry   +----------+-+  |contexts        |  |
   +------------+          | smn_array  |  |  +-------------+--+---+
                           | 32 x 32    | +-+--+-------+ | smn_softmax  |
                           +-----+------+ |smn_requant | | smn_layernorm|
                                 | rows   +-----+------+ +------+-------+
                                 +-->+-----------+  |           |
                                     | smn_accum +--+           |
                                     +-----------+  |           |
   +------------------------------------------------+-----------+--+
   |  smn_spad: 8 groups x 8 banks x 2,048 x (64 + 8) SECDED,       |
   |  16 KiB parameter store with scrubber                          |
   +----------------------------------------------------------------+
```

## Features

- 32 processing elements of 32 bit-split 8x4 multipliers, with a sign
  control on every multiplier and the 4-bit shift at the adder-tree output,
  in 8x4 mode (projections, feed-forward) and 8x8 mode (QK^T and attention
  times V).
- GEMM steps with 32-bit bias, 32-bit requantization factor, round half away
  from zero, residual add, GELU table and saturation counting.
- Double-buffered partial-sum banks and weight halves, with weight sub-stages
  prefetched behind compute and each weight block checked by CRC-32 and tag.
- 1 MiB scratchpad of 64 single-port banks with Hsiao SECDED, a 16 KiB
  parameter store with a background scrubber, sub-word read-modify-write and
  an initialization sweep. Every port has a request buffer of two entries
  and a ready output taken from a register, and the grant works on the
  buffer heads, oldest first.
- 256-bit AXI4 master with 32 reads and 32 writes in flight, 2-D transfers,
  write-response tracking, response time-outs and orphan handling.
- Descriptor ring with doorbell, completion records, coalesced done
  interrupt, fault interrupt and a 16-entry fault log.
- QK^T and attention times V per head, with heads addressed by a 4-byte
  column offset and slices narrower than a word written by read-modify-write.
- Softmax unit with a masked row maximum, the 256-entry exponential table, a
  17-bit sum and a pipelined reciprocal, a 64-key row every 4 cycles.
- Layer-norm unit with the three-stage pipeline, an exact variance term, a
  pipelined inverse square root and int8 gamma and beta, 32 elements a cycle.
- Command processor with an eight-step window and five start ports (loads,
  stores, array steps, softmax and layer norm), so an independent step
  starts behind a waiting one, weight prefetch ahead of
  dispatch, row counts for chunked layers and queued DMA transfers.
- Error manager that classifies every fault, takes events that their units
  hold until taken, closes the write gate, drains the engine, rewrites the
  words of reported double-bit errors and retries from the last layer
  boundary.

The interface is specified in [doc/interface.rst](doc/interface.rst). The
architecture, the internal unit contracts, the programming model and the
design review are in [doc/](doc/). The register header for software is
[include/smn_regs.h](include/smn_regs.h).

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make COVERAGE=1 test formal elab lint formal-sim && make COVERAGE=1 coverage && make mutants
```

The tests run once, and `coverage` reads what they wrote. They are built
with line and branch coverage, apart from the four sweep builds of the top
level, whose data added nothing to it. The proofs and the synthesis lint share the first
call with the tests, which start with the longest runs so that their builds
are not left to the end.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build with the checkers; waivers with reasons are in `rtl/lint/verilator.vlt` |
| `make test` | every unit and top-level test on Verilator with assertions, from random initial state; the `SIM` setting given in `tools/README.rst` runs them on the project's simulator, and `COVERAGE=1` builds them with line and branch coverage, the sweep builds of the top level excepted |
| `make elab` | synthesis lint of every shipped build, refusing latches, loops, undriven and multiply driven nets |
| `make mutants` | the committed one-line RTL faults of each unit whose tests pass, each against the test that must catch it |
| `make formal` | formal proofs of the FIFO, the scratchpad's arbiter, grants and event queues, the error manager's log and write gate and the step window at small sizes, listed in the verification plan under Formal properties; a proof that fails, errors or runs out of time fails the target |
| `make formal-sim` | the same properties as concurrent assertions in the project's simulator, on a random testbench of each formal harness |
| `make coverage` | merges the data that `make COVERAGE=1 test` wrote and reports line and branch coverage of the shipped RTL by unit, with the cover points of the [verification plan](doc/verification.rst); it starts no test, so `make COVERAGE=1 lint test elab coverage` runs each test once, and it fails below 90% lines or branches, on a missed cover point or on missing data |
| `make synth` | synthesis of the default build at the slow corner (not in CI) |
| `make formal-m26` | proof that mutant m26 leaves the scoreboard's outputs unchanged (not in CI) |
| `make gls` | one top-level test (`top_gemm_boundary`) on the synthesized netlist of the default build, through the same harness and model, passed by its own PASS line and its GEMM check; `GLS_BUILD=pe8_m8_d256` takes the smallest build and `top_d256_gemm_boundary` (not in CI) |
| `make gls-x` | the same netlist started with every register, net and RAM word unknown, reset, and checked for known handshake and interrupt outputs in the first cycle after reset (not in CI) |
| `make pnr` | synthesis, layout at the slow and fast corners and equivalence checks of every unit of the default build at its shipped size, or of one with `UNIT=<module>` (not in CI) |

The tool-specific commands are in [tools/](tools/README.rst). The shipped
builds are listed in `rtl/build_*.f`.

Each build of a test model is compiled once for all the tests that use it,
and a mutant rebuilds only the model of its own test. Every run records a
digest of the sources with its seed and arguments (`run.key` in the test
folder), and `make mutants` takes the unchanged design's result of a
mutant's test from the last `make test` or `make COVERAGE=1 test` when they
match, building and running the test again otherwise. Where ccache is
installed, the model builds and the mutants share one compiler cache in
`build/ccache`.

`.ci/run` on a clean clone of this tree (RTL of commit `7f32a26`; the
commits after it change documents and logs only), package installation
included, took 11 minutes 14 seconds on eight cores with an empty compiler
cache (about 76 CPU minutes), on a machine that ran synthesis and the
gate-level test beside it. It was not run on two cores. On an earlier tree
it took 48 minutes 2 seconds on two cores (91 CPU minutes).

`make formal` proves or checks nine jobs. In the run above the event-queue
proof took 211 s of wall time, the grant proof under changing room 47 s,
the scoreboard 30 s, the grant proof 6 s and the others 16 s or less, and
`make formal-sim` takes about five seconds. The event-queue proof and the grant
proof under changing room have a wall-clock limit of 1,800 s and the
others 600 s.

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| array busy in the projection and feed-forward GEMMs of the target layer, 200-cycle memory, X, Y and residual in different groups | 99.5% of GEMM cycles (49,152 of 49,384) | at least 85% | `make test`, test `top_perf_layer` |
| the same with X, Y and residual in one group | 92.7% (49,152 of 53,046) | at least 85% | `make test`, test `top_perf_layer_shared` |
| array busy in one GEMM of K 1,024 and N 512, 200-cycle memory, at 1, 2, 4 and 7 blocks per sub-stage | at 16 tokens 78.9%, 81.6%, 71.4% and 69.5% of GEMM cycles (best 8,192 of 10,044, missed); at 32 tokens 99.3% at 1 and 2 (16,384 of 16,498 and of 16,507) | at least 85% | `make test`, tests `top_perf_tokens16`, `top_perf_tokens32` |
| job cycles of those six GEMMs with their loads and stores (no attention, no layer norm) | 51,857 (60,352 in one group) | whole layer in at most 64,000 | `make test`, tests `top_perf_layer`, `top_perf_layer_shared` |
| the target layer (sequence 64, hidden 256, feed-forward 1,024, 4 heads), 200-cycle memory, the program of the programming manual | 58,370 cycles from the doorbell to the completion record | at most 64,000 | `make test`, test `top_layer_target` |
| attention of the target layer, QK, SOFTMAX and AV of 4 heads, in the order and placement of the programming manual | 4,495 cycles | about 4,400 by the budget | `make test`, test `top_attn_cycles` |
| softmax of the design against float64 | worst 0.827 LSB, every element inside | 2 LSB for 99.9% | `make test`, test `top_softmax_accuracy` |
| layer norm of the design against float64, 217,088 outputs over H of 64 to 1,024 | worst 0.500 LSB, every element inside | 1 LSB for 99.9% | `make test`, test `top_layernorm_accuracy` |
| array busy in the projection and feed-forward GEMMs of the whole target layer | 98.4% of GEMM cycles (49,152 of 49,963) | at least 85% | `make test`, test `top_layer_target` |
| array rows per cycle, back-to-back passes, every mode and size | 1.000 | 1 | `make test`, tests `array_throughput_*` |
| scratchpad ports asking in every cycle: the stream, the tile loader, the requantizer's writes and the DMA, each alone, all four together, and the stream behind three queued events | 512 requests accepted and granted in 512 cycles in every case, 5 cycles from handshake to data at the shortest | one request a cycle | `make test`, test `spad_rate` |
| tile reads of a weight block while the DMA writes the next block of the same half, default build | 14 to 95 cycles in each of eight rounds with both accepted in one half, outputs bit-exact, and no tile read before the acknowledgement of a write to its words | bit-exact | `make test`, tests `top_weight_blocks`, `top_weight_block_acks` |
| memory port, 200-cycle latency | 32 reads and 32 writes in flight, one beat per cycle each way | 32 of 256 bytes, 12.8 GB/s | `make test`, tests `dma_outstanding_*` |
| fault logged after an AXI SLVERR, engine drained, next job bit-exact | logged within 5 cycles of the response, port quiet 69 and 91 cycles after the log entry | within 2,000 cycles | `make test`, test `top_slverr_read` |
| fault logged after its cause (the bit flip, the block's last beat, the error beat or write response), for a double-bit error, a CRC mismatch and read and write SLVERR at four random places each, then the port quiet and the retry and next job bit-exact | worst 168, 8, 5 and 4 cycles to the log entry, port quiet 47, 163, 182 and 53 cycles after it; 64 more double-bit errors logged within 328 cycles (`top_recovery_ecc`) | within 2,000 cycles | `make test`, test `top_recovery` |
| the largest legal layer (sequence 512, hidden 1,024, 16 heads, feed-forward 4,096) by its chunked program, reference model against NumPy | every one of 524,288 outputs equal, in 63 to 91 s of CPU time on one core for the model and NumPy together (two runs on the shared machine) | bit-exact | `make test`, test `model_layer_max` |
| the largest legal layer (sequence 512, hidden 1,024, 16 heads, feed-forward 4,096) by its chunked program on the default build, 200-cycle memory, against the model | bit-exact, 7,823,470 cycles from the doorbell to the completion record, 6,291,456 array rows of GEMMs, 661 s of simulation on a loaded machine (RTL of `6a2da14`, before the register file's tail compares were put side by side) | bit-exact | `make layer-max` (not in CI) |
| softmax and layer norm of the reference model against float64 | worst 0.86 LSB and 0.5 LSB, every element inside | 2 LSB and 1 LSB for 99.9% | `make test`, test `model_selftest` |
| softmax unit, cycles per 64-key row over a 512-row step, port always ready | 4.15 (4.00 in steady state) | at most 8 | `make test`, test `softmax_throughput` |
| layer-norm unit alone, elements per cycle with an always-ready port, H of 64, 256 and 1,024 | 32.0 sustained at each (28.9, 30.8 and 30.6 over whole steps of 512, 512 and 256 rows with the gamma and beta load, fill and drain) | 32 for H of 256 and more | `make test`, test `ln_throughput` |
| layer-norm unit alone at the slow corner, 2.5 ns | +15 ps by the layout estimate, +62 ps with ideal unbuffered nets, from the gamma buffer's read clock into a lane's gamma product (no lane product that starts at a register among the 200 worst endpoints), 173,760 cells, 16 `fakeregfile_64x64` (an earlier revision) | no negative slack | `make synth-unit UNIT=smn_layernorm` |
| default build at the slow corner, 2.5 ns | +21 ps by the layout estimate; with ideal unbuffered nets 10 endpoints miss, the worst -49.7 ps (from `rst_n` into the register file's `sat_total_reg`) and between registers -17.5 ps (a requantizer lane's middle sum, +373.4 ps after that unit's layout) | no negative slack | `make synth`, see `syn/README.rst` |
| cells and macros of the same build | 878,314 cells (176,364 registers), 130 `fakeram7_2048x39`, 66 `fakeregfile_64x64` | | `make synth` |
| that netlist in the simulator, the GEMM test from descriptor to memory with requantization | `PASS top_gemm_boundary`, 3 GEMMs equal to the model, 4,713 cycles as on the RTL, 137 s to build and 13 s to run | the test's PASS line and GEMM check | `make gls` |
| that netlist from unknown state, every valid, ready and interrupt output in the first cycle after reset | all 12 known after a reset of 1 and of 8 cycles, `ID` read as `0x534D4E10` in the next cycle, sweep done within 3,000 cycles | every control output known | `make gls-x` |
| the smallest build's netlist (`pe8_m8_d256`, 588,068 cells, an earlier revision), the whole-layer tests | `PASS top_d256_layer_random`, 1,505,000 cycles as on the RTL, 375 s to build and 6,898 s to run; `PASS top_d256_layer_spill`, 2,096,749 cycles as on the RTL, 8,488 s to run, the two side by side | the test's PASS line | `make gls GLS_BUILD=pe8_m8_d256 GLS_TEST=top_d256_layer_random TEST_TIMEOUT=20000` and the same with `GLS_TEST=top_d256_layer_spill` |
| layout of every unit of the default build at its shipped size, each alone, at WC and BC, 2.5 ns, with every input launched no later than 30 ps after the earliest rising clock arrival at a register or macro of the unit | all eleven units with every net routed, no router violation and no negative setup or hold slack; worst setup +199.2 ps (`smn_layernorm`, WC) and then +238.6 ps (`smn_spad`), worst hold +2.8 ps (`smn_dma`, BC); every input launched 2.0 ps or more ahead of that bound on the routed wires; eight units on the release RTL, and the command queue, the register file and the DMA with their later fixes of the job ring and the completion record's time-out; all eleven routed netlists equal to their RTL with free registers and from reset | no negative slack, no violation, equal | `make pnr UNIT=<unit>`, see `syn/README.rst` |
| the seeded top-level tests of the default and smallest builds on seeds other than CI's, with the arguments of `make test` | 8,950 runs of 119 tests (80 seeds each of the short tests, 10 of the 11 long ones), about 306 million cycles, no output, memory image or status that differed from the model and no hang; 55 runs of five tests failed on faults of the tests themselves and on the order of `HALTED` and retirement, which the specification now states, and each of the 55 passes on the release RTL; on the release RTL the whole-layer test of each of the three other shipped builds passes on 20 new seeds (60 runs, 58 million cycles) | no failure | the models of `make test` run by hand (not a make target) |
| line and branch coverage of the shipped RTL, and the cover points of the verification plan | 99.2% of line points (837 of 844) and 99.0% of branch points (1,443 of 1,457) from the unit tests and the default build's top-level tests, 45 of 45 cover points hit | 90% each, every cover point | `make COVERAGE=1 test coverage` |
| one-line RTL faults (36 rows across ten units, 19 in control logic; m01, m09 and m18 left the table when their lines left the design, and m39 was drawn in place of m01) | 35 killed, 1 survivor (m26) proved equivalent under the decode's ranges and waived | every one killed or proved equivalent, at most two waived | `make mutants` and `make formal-m26`, tables in `dv/mutants/` |
Layout and the equivalence check of the routed netlists run unit by unit
(`make pnr`). `syn/README.rst` names the units, their sizes and their
figures. The gate-level test and the start from unknown state run on the
netlist of the default build, and `GLS_BUILD` selects another, as
`tools/README.rst` describes.

## Release 1.0

Release 1.0 has the RTL of commit `abe6550`. This tree adds fixes to it:
a ring tail moved back onto the active job's slot now advances with the
head, a RING_SIZE write clears the head in the cycle it takes effect, a
completion record whose write times out completes as failed, and a fetch
or record request that the DMA has not taken is withdrawn on an abort or
engine reset. The layouts launch every unit input from the earliest leaf
of the unit's clock tree. The tree (RTL of commit `7f32a26`) was checked
as follows.

| condition | run | result |
|---|---|---|
| CI | `.ci/run` on a clean clone, eight cores | passed in 11 minutes 14 seconds: 378 tests passed and 1 known failure (`top_perf_tokens16`), 9 proofs, 18 formal-sim runs, lint and synthesis lint of five builds, coverage as in the results, 35 mutants killed and 1 waived |
| synthesis of the default build | `make synth` | +21 ps by the layout estimate; with ideal unbuffered nets 10 endpoints miss by up to 49.7 ps, as the known issues say |
| layout of every unit at its shipped size | `make pnr UNIT=<unit>` for each of the eleven units | every net routed, no router violation, no negative setup or hold slack at WC and BC, with the inputs launched from the earliest leaf of each unit's clock tree; every unit on its RTL of this tree |
| equivalence of every routed netlist | inside `make pnr` | all eleven equal to their RTL with free registers and from reset |
| the default netlist in the simulator | `make gls`, `make gls-x` | `PASS top_gemm_boundary`, 4,713 cycles as on the RTL; every control output known after a reset of 1 and of 8 cycles, `ID` read as `0x534D4E10` |
| the largest legal layer | `make layer-max` | bit-exact against the model, 7,823,470 cycles, 661 s of simulation, on the RTL of `6a2da14` (the register file's tail compares were put side by side after it) |
| known issues | the list below | no missing feature, no known data corruption or hang; one failing test, `top_perf_tokens16`, a missed busy target at 16 tokens |

The figures that miss or come close to a target remain in the list below.

## Known issues

Each line is a failing test, a missed target, a weakness found or a feature
not yet built.

- Synthesis of the default build (`make synth`) meets the clock by the
  layout estimate with 21 ps to spare, but with ideal unbuffered nets 10
  endpoints miss: five from the unbuffered `rst_n` net (worst -49.7 ps,
  into the register file's `sat_total_reg`) and five between registers, in
  the requantizer lanes' middle sum (-17.5 ps), whose RTL has not changed
  since the release netlist, where the same path met by 18.3 ps. That
  unit's layout meets by 373.4 ps at WC. Earlier runs on the way to this
  RTL missed between registers by up to 161 ps on paths that the runs
  before had met, as `syn/README.rst` describes.
- The scratchpad alone (`make synth-unit UNIT=smn_spad`) has no path from an
  input port to an output port, and every path between registers meets with
  ideal unbuffered nets (worst +225 ps), but paths from `rst_n` into the
  request buffers miss by up to 146 ps on the unbuffered reset net. Its
  layout meets.
- Attention of the target layer (QK, SOFTMAX and AV of 4 heads) takes 4,495
  cycles against about 4,400 in the plan's budget, of which the array streams
  4,096. AV of the last head waits about 190 cycles for the last write of the
  AV before it, since both write columns of the same O rows and the step
  window holds back a write after write between two array steps as well.
- At 16 tokens a GEMM misses the array busy target of 85% of GEMM cycles
  (`top_perf_tokens16`, in `dv/known_failures.txt`). With K 1,024, N 512
  and 200 cycles of memory latency the best is 81.6% at two blocks per
  sub-stage, against 99.3% at 32 tokens. On the memory port the weight
  blocks, 517 beats for 512 array rows each, arrive at 0.75 to 0.88 beats a
  cycle and up to 790 cycles apart, because the reads of a sub-stage start
  only when its half has been released, so the memory latency shows at
  every sub-stage.
- The activation stream keeps one row a cycle up to 8 cycles from
  handshake to data (its row buffer holds `SMN_SPAD_RD_LAT + 5` rows) and
  falls to 0.909 rows a cycle at 9 and 0.834 at 10 (`array_latency_*`). In
  `top_perf_layer` the array now idles 232 of 49,384 GEMM cycles, against
  1,557 with the scratchpad's earlier guesses, so grant waits of the stream
  are rare there, but a program that keeps the stream's banks busy from
  other ports can slow it.
- The last bank of each GEMM, QK or AV drains in 155 cycles from its last
  row to the pass completion, against about 135 in the plan. The bank is
  released 135 cycles after its last row, and the last row then takes 20
  more through the requantizer's lanes, its write and the scratchpad's
  acknowledgement. Two attempts were taken out again: marking the bank full
  while its last rows were still on their way to the RAM broke the contract
  that `requant_pe8` and `requant_parity` rely on, and a bypass of the
  requantizer's output added a path from the scratchpad's ready.
- `.ci/run` took 48 minutes on two cores on an earlier tree, above the aim
  of half an hour, and has not been measured on two cores since (about 76
  CPU minutes on this tree). Most of
  the CPU time goes to the compiles of the five top-level builds and the
  longest top-level tests.
- The proof limits count wall-clock time, so a heavily loaded machine can
  fail a proof that passes otherwise, as was seen for the earlier grant
  proofs at a load of about 25 on eight cores. The event-queue proof and
  the grant proof under changing room have a limit of 1,800 s and the other
  jobs 600 s.
- The grant proofs bound the wait of a buffer head through an
  over-approximating budget, so no run shows that the derived wait of 11
  cycles of the harness (20 in the block) is reached.
- The error manager's log proof is bounded at 24 cycles, and the step
  window proof takes the presence of each entry from the design's own
  state, as the Formal properties section of the verification plan
  explains.
- One mutant, m26, survives and is waived in `dv/mutants/waived.txt`.
  `make formal-m26` proves it equivalent by k-induction, for the scoreboard
  alone with the ranges that the decode gives stated as assumptions. The
  decode itself is not part of the proof.
- The split of the command processor (dispatch and range check now in
  modules of their own) and of the DMA read path (response side) was not
  proved equivalent to the RTL before it. A formal attempt on the command
  processor did not finish. The unit tests give the same cycle counts
  before and after, and synthesis of the command processor gave the same
  figures before and after its split.
- `top_psum_drop_phases` reaches a drop only when a drain read of one bank
  and an accumulate read of the other find parity errors in the same cycle,
  since the abort stops the reads within a few cycles of the first fault.
  It moves the start of the planted rows by one row per job and fails if
  none of its four jobs drops a fault. `top_psum_dropped` checks the rule
  of one `PSUM_PARITY` fault per read at its lowest column, and drops
  nothing.
- Line coverage counts blocks and case items only. Continuous assignments
  carry no line point, so `smn_npu_top` and much of the datapath are not
  measured by it, and a high figure says less than it would for
  procedural code.
- The scratchpad's setup slack after layout has moved by more than 100 ps
  between runs that differ little: its sixth run (`make pnr UNIT=smn_spad`,
  hold margin 40 ps) met by 23.5 ps at WC and the fifth, with a hold margin
  of 20 ps, missed by 109.0 ps, on paths from the banks' check bits through
  the error decode into the ports' read data. Its seventh run, on the RTL
  that registers only the bits that can change, met by 243.7 ps (those
  paths by 291.0 ps), and its eighth, with the inputs launched from the
  earliest leaf, meets by 238.6 ps (paths from the check bits by
  342.7 ps), so a later netlist may still come closer to the clock than
  this figure suggests. The 40 ps hold margin costs 14,516 hold buffers in
  that run.
- In the five units with `fakeregfile_64x64` macros the clock tree reaches
  the macros up to 292 ps ahead of the farthest registers. Their inputs
  are launched from that earliest leaf, so an input that reaches a register
  directly carries a chain of hold buffers of about that length. The
  accumulator grows from 26,191 cells in synthesis to 50,971 in layout,
  16,633 of them hold buffers, and the layer-norm unit's setup slack from
  its `lnm_req_ready` input is +199.2 ps (`make pnr UNIT=<unit>`).
- The gate-level runs use cell models that carry no timing, so they check
  the netlist's logic but not its delays or hold. `make gls` runs one GEMM
  test on the default build, from the harness's random register values,
  not from unknown state. On the smallest build's netlist of an earlier revision the whole-layer tests `top_d256_layer_random` and
  `top_d256_layer_spill` pass, and `top_d256_layer_spill_chunk12` has not
  been run. The start from unknown state is checked with idle inputs only
  (3,000 cycles and two register reads), so an unknown value that a job
  could draw from a register without reset is not looked for.
- The specification gives no minimum length for `rst_n`. The netlist leaves
  reset with known control outputs after one cycle and after eight, which
  the top-level harness holds, and `top_rst_n_one_cycle` resets the RTL for
  one cycle in mid-traffic and during an engine reset. No unit testbench
  drives a reset of one cycle.
- Synthesis of the default build turns 957 register bits into constants
  (1,357 before the scratchpad's registers were reduced to the bits that
  change, 9,090 before those of the other units), taking each register that no reset sets to start at its
  constant value. Those bits are known from the start in the gate-level
  runs although the RTL starts them unknown. The log does not break them
  down by unit.
- The bound checkers are not compiled into the gate-level runs, because the
  RTL scopes they bind to are not in the netlist. The scratchpad read trace
  of the fault-accounting tests comes from the top-level checker, so those
  tests cannot run on a netlist.
- The layer-norm unit's synthesis alone in the results table was taken on
  an earlier revision, before the S1*S1 of its statistics was split.
- The scratchpad's ports and their requesters are reset by the same
  synchronous reset, so in the first cycle of a reset a ready and a valid
  can both still be high from the cycle before. Such a handshake is void,
  because both sides are in reset, and the scratchpad's unit testbench
  accepts it. The block's own ports accept nothing in reset.
- `top_fault_accounting_withdrawn` reaches a second read that is accepted
  before the abort and granted after it in 7 of its 8 jobs, each granted
  exactly one cycle after the abort. A change of the grant order or of the
  abort's timing can drop that count to zero, which fails the test. It takes
  the grant of a read from its response, four cycles earlier, since neither
  trace records grants.
- The error rewrite runs alone on the scratchpad once the drain is quiet,
  so its port's buffer never fills and `erw_req_ready` never falls while
  a rewrite word is presented. The cover point of a waiting rewrite word
  could no longer be hit and was replaced by one of two words accepted in
  consecutive cycles (`c_spad_erw_burst`), so the error manager's hold of a
  refused word is not exercised.
- The paths between registers of the default build, timed with ideal
  unbuffered nets, move by up to about 200 ps when the RTL of another unit
  changes. A change of the layer-norm statistics that left every other unit
  as it was made two paths of the DMA's store burst and the tile sequencer
  miss by 151 ps and 92 ps through nets of 66 to 200 loads, and a rewrite of
  one expression that gives the same logic brought them back above zero.
  Layout buffers such nets, and every unit meets after layout, but the
  figure of `make synth` alone says little about a path's real margin.
- A completion record or descriptor fetch held back by an orphan waits
  until the orphan's late response or `rst_n`, and only an `ENGINE_RESET`
  (or, for a fetch, an abort) ends the wait, as the specification states.
  The engine reset withdraws every record that the DMA has not yet taken,
  so a job whose record meets a short stall of the write channel in the
  cycle of the reset also retires `ENGINE_RESET` without a record. No
  top-level test holds a mask fetch behind an orphan (the control unit's
  `ctrl_withdraw_fetch` does) or writes `ENGINE_RESET` while a job still
  runs with the record ID orphaned.
- The in-order matching of scratchpad responses is written six times, in the
  activation stream, the tile loader, the requantizer, the softmax unit, the
  layer-norm unit and the DMA's store path, each with its own count of reads
  in flight and of reads dropped by an abort. One shared module with one
  set of checker assertions would serve them all.
