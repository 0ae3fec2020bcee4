# Simancas-NPU

Simancas-NPU is an integer transformer-encoder accelerator block for an
automotive cockpit SoC. It takes 8-bit activations and 4-bit weights, runs
layer programs that software places in a descriptor ring, and reports every
job with a completion record. A corrupted inference is reported and retried,
never returned silently. The RTL is Verilog-2005, with checkers in
SystemVerilog, for ASAP7 at 400 MHz.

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
  an initialization sweep.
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
| `make formal` | formal proofs of the DMA queue, the scratchpad's arbiter, grants and event queues, the error manager's log and write gate and the step window at small sizes, listed in the verification plan under Formal properties; a proof that fails, errors or runs out of time fails the target |
| `make formal-sim` | the same properties as concurrent assertions in the project's simulator, on a random testbench of each formal harness |
| `make coverage` | merges the data that `make COVERAGE=1 test` wrote and reports line and branch coverage of the shipped RTL by unit, with the cover points of the [verification plan](doc/verification.rst); it starts no test, so `make COVERAGE=1 lint test elab coverage` runs each test once, and it fails below 90% lines or branches, on a missed cover point or on missing data |
| `make synth` | synthesis of the default build at the slow corner (not in CI) |
| `make formal-m26` | proof that mutant m26 leaves the scoreboard's outputs unchanged (not in CI) |
| `make gls` | one top-level test (`top_d256_gemm_boundary`) on the synthesized netlist of the smallest build, through the same harness and model, passed by its own PASS line (not in CI) |
| `make gls-x` | the same netlist started with every register, net and RAM word unknown, reset, and checked for known handshake and interrupt outputs in the first cycle after reset (not in CI) |
| `make pnr` | synthesis, layout at the slow and fast corners and equivalence check of each unit that `syn/README.rst` names, or of one with `UNIT=<module>` (not in CI) |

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

`.ci/run` on a clean clone of the landed tree, package installation
included, took these times. The two runs shared the machine, each limited
to its own cores.

| cores | wall time | CPU time |
|---|---|---|
| 2 | 48 minutes 2 seconds | 91 minutes |
| 6 | 18 minutes 59 seconds | 103 minutes |

Before the changes above, a run on eight cores took 34 minutes and 189 CPU
minutes.

`make formal` proves or checks nine jobs. The event-queue proof takes about
seven minutes on one core and the grant check under changing room about
four, the others two minutes or less, and `make formal-sim` takes about
five seconds.

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| array busy in the projection and feed-forward GEMMs of the target layer, 200-cycle memory, X, Y and residual in different groups | 96.5% of GEMM cycles (49,152 of 50,917) | at least 85% | `make test`, test `top_perf_layer` |
| the same with X, Y and residual in one group | 90.1% (49,152 of 54,574) | at least 85% | `make test`, test `top_perf_layer_shared` |
| job cycles of those six GEMMs with their loads and stores (no attention, no layer norm) | 53,405 (61,893 in one group) | whole layer in at most 64,000 | `make test`, tests `top_perf_layer`, `top_perf_layer_shared` |
| the target layer (sequence 64, hidden 256, feed-forward 1,024, 4 heads), 200-cycle memory, the program of the programming manual | 60,040 cycles from the doorbell to the completion record | at most 64,000 | `make test`, test `top_layer_target` |
| attention of the target layer, QK, SOFTMAX and AV of 4 heads, in the order and placement of the programming manual | 4,610 cycles | about 4,400 by the budget | `make test`, test `top_attn_cycles` |
| softmax of the design against float64 | worst 0.827 LSB, every element inside | 2 LSB for 99.9% | `make test`, test `top_softmax_accuracy` |
| layer norm of the design against float64, 217,088 outputs over H of 64 to 1,024 | worst 0.500 LSB, every element inside | 1 LSB for 99.9% | `make test`, test `top_layernorm_accuracy` |
| array busy in the projection and feed-forward GEMMs of the whole target layer | 95.5% of GEMM cycles (49,152 of 51,492) | at least 85% | `make test`, test `top_layer_target` |
| array rows per cycle, back-to-back passes, every mode and size | 1.000 | 1 | `make test`, tests `array_throughput_*` |
| memory port, 200-cycle latency | 32 reads and 32 writes in flight, one beat per cycle each way | 32 of 256 bytes, 12.8 GB/s | `make test`, tests `dma_outstanding_*` |
| fault logged after an AXI SLVERR, engine drained, next job bit-exact | logged within 5 cycles of the response, drained in 71 to 109 cycles | within 2,000 cycles | `make test`, test `top_slverr_read` |
| fault logged after its cause (the bit flip, the block's last beat, the error beat or write response), for a double-bit error, a CRC mismatch and read and write SLVERR at four random places each, then the port quiet and the retry and next job bit-exact | worst 133, 11, 6 and 4 cycles to the log entry, port quiet 14, 85, 130 and 47 cycles after it; 64 more double-bit errors logged within 368 cycles (`top_recovery_ecc`) | within 2,000 cycles | `make test`, test `top_recovery` |
| the largest legal layer (sequence 512, hidden 1,024, 16 heads, feed-forward 4,096) by its chunked program, reference model against NumPy | every one of 524,288 outputs equal, in 63 to 91 s of CPU time on one core for the model and NumPy together (two runs on the shared machine) | bit-exact | `make test`, test `model_layer_max` |
| the largest legal layer (sequence 512, hidden 1,024, 16 heads, feed-forward 4,096) by its chunked program on the default build, 200-cycle memory, against the model | bit-exact, 8,117,491 cycles from the doorbell to the completion record, 6,291,456 array rows of GEMMs, 696 s of simulation | bit-exact | `make layer-max` (not in CI) |
| softmax and layer norm of the reference model against float64 | worst 0.86 LSB and 0.5 LSB, every element inside | 2 LSB and 1 LSB for 99.9% | `make test`, test `model_selftest` |
| softmax unit, cycles per 64-key row over a 512-row step, port always ready | 4.15 (4.00 in steady state) | at most 8 | `make test`, test `softmax_throughput` |
| layer-norm unit alone, elements per cycle with an always-ready port, H of 64, 256 and 1,024 | 32.0 sustained at each (28.9, 30.8 and 30.6 over whole steps of 512, 512 and 256 rows with the gamma and beta load, fill and drain) | 32 for H of 256 and more | `make test`, test `ln_throughput` |
| layer-norm unit alone at the slow corner, 2.5 ns | +34 ps by the layout estimate, -56 ps with ideal unbuffered nets (from `rst_n`), +7 ps from a register (lane products), square root +68 ps, 169,662 cells, 16 `fakeregfile_64x64` | no negative slack | `make synth-unit UNIT=smn_layernorm` |
| default build at the slow corner, 2.5 ns | +35 ps by the layout estimate, -124 ps with ideal unbuffered nets (from the error manager's rewrite index through a scratchpad request into the grant's reservation registers), -73 ps from `rst_n` into the DMA's store burst registers, -13 ps in the softmax product, layer-norm square root met | no negative slack | `make synth`, see `syn/README.rst` |
| cells and macros of the same build | 866,420 cells (170,593 registers), 130 `fakeram7_2048x39`, 66 `fakeregfile_64x64` | | `make synth` |
| cells and macros of the smallest build (`pe8_m8_d256`), the netlist of the gate-level runs | 577,725 cells (118,781 registers), 130 `fakeram7_2048x39`, 42 `fakeregfile_64x64` | | `make synth SYNTH_BUILD=pe8_m8_d256` |
| that netlist in the simulator, the GEMM test from descriptor to memory with requantization | `PASS top_d256_gemm_boundary`, 3 GEMMs equal to the model, 12,413 cycles as on the RTL, 98 s to build and 29 s to run | the test's PASS line | `make gls` |
| that netlist from unknown state, every valid, ready and interrupt output in the first cycle after reset | all 12 known after a reset of 1 and of 8 cycles, `ID` read in the next cycle, sweep done within 3,000 cycles | every control output known | `make gls-x` |
| layout of eight units and nine modules of the larger units, each alone (the array at 8 PEs of 8 multipliers, the requantizer at 8 lanes) at WC and BC, 2.5 ns | every net routed, no router violation, worst setup +177 ps (`smn_dma_wr`, WC), worst hold +10.3 ps (`smn_softmax_max`, BC), every routed netlist equal to its RTL | no negative slack, no violation, equal | `make pnr`, see `syn/README.rst` |
| line and branch coverage of the shipped RTL, and the cover points of the verification plan | 99.2% of line points (791 of 797) and 99.1% of branch points (1,427 of 1,440) from the unit tests and the default build's top-level tests, 39 of 39 cover points hit | 90% each, every cover point | `make COVERAGE=1 test coverage` |
| one-line RTL faults (36 rows across ten units, 19 in control logic; m09 and m18 left the table when their lines left the design) | 35 killed, 1 survivor (m26) proved equivalent under the decode's ranges and waived | every one killed or proved equivalent, at most two waived | `make mutants` and `make formal-m26`, tables in `dv/mutants/` |
Layout and the equivalence check of the routed netlists run unit by unit
(`make pnr`). `syn/README.rst` names the units, their sizes and their
figures. The gate-level test and the start from unknown state run on the
netlist of the smallest build only, as `tools/README.rst` describes.

## Known issues

Each line is a failing test, a missed target, a weakness found or a feature
not yet built.

- `top_fault_accounting_rows` expects every planted word of a 64-byte block
  of a SOFTMAX row to be logged, while the event rules only require the
  words of requests granted before the abort. It passes because the softmax
  unit now issues the two 32-byte reads of a block in consecutive cycles.
  When the unit issued one read every six cycles, the abort raised by a
  fault in the first read withdrew the second ungranted, so two of four
  words were logged. A trace of every scratchpad read of that run showed no
  event lost.
- Attention of the target layer (QK, SOFTMAX and AV of 4 heads) takes 4,610
  cycles against about 4,400 in the plan's budget, of which the array streams
  4,096. AV of the last head waits about 190 cycles for the last write of the
  AV before it, since both write columns of the same O rows and the step
  window holds back a write after write between two array steps as well.
- The last bank of each GEMM, QK or AV drains in 155 cycles from its last
  row to the pass completion, against about 135 in the plan. The bank is
  released 135 cycles after its last row, and the last row then takes 20
  more through the requantizer's lanes, its write and the scratchpad's
  acknowledgement. Two attempts were taken out again: marking the bank full
  while its last rows were still on their way to the RAM broke the contract
  that `requant_pe8` and `requant_parity` rely on, and a bypass of the
  requantizer's output added a path from the scratchpad's ready.
- `.ci/run` takes 48 minutes on two cores and 19 on six, above the aim of
  half an hour on two cores. Most of the CPU time goes to the compiles of the
  five top-level builds and the longest top-level tests, and the
  event-queue proof alone takes about seven minutes on one core.
- One mutant, m26, survives and is waived in `dv/mutants/waived.txt`.
  `make formal-m26` proves it equivalent by k-induction, for the scoreboard
  alone with the ranges that the decode gives stated as assumptions. The
  decode itself is not part of the proof.
- Synthesis of the default build meets the clock by the layout estimate
  (+35 ps) but misses by up to 124 ps with ideal unbuffered nets. The worst
  endpoints are the scratchpad's reservation registers (-124 ps from the
  error manager's rewrite index, -28 ps from the DMA's load buffer, -14 ps
  from the array tile loader), reached through a scratchpad request and the
  follow-on guess. Two attempts were made on this path: the waiting
  requests are now granted from registered decodes (-267 ps before), and
  the reservation was re-pipelined in an earlier change. Next come the DMA's
  store burst registers and `sat_total_reg` of the registers from `rst_n`
  (-73 ps and less, a net that layout buffers), the softmax product (-13 ps,
  from the exponent bits through the multiplier's recoding) and a layer-norm
  lane (-1 ps). The layer-norm square root, whose stages now take two cycles
  each, meets. The command processor's range check met in this run (+74 ps)
  but missed by 79 ps in an earlier run on other RTL. A copy of the
  reciprocal per pair of softmax lanes and an earlier add of the row lines in
  the range check did not gain and were taken out. These figures move by up
  to about 150 ps between runs on unchanged RTL. Hold is not timed before
  layout.
- With ideal unbuffered nets, synthesis of the scratchpad alone misses by
  up to 427 ps under the 750 ps input budget, from a request address
  through the lane decode of a new request and the clash test of the
  follow-on guesses into the reservation registers
  (`u_grant.resv_valid_reg`), and the ready outputs miss by up to 138 ps.
  About 1,450 ps of that path after the input delay pass in the unbuffered
  fan-out of the address bits and in the decode, before the grant logic, so
  the unit figure did not improve with the registered decodes although the
  full build did. The
  same run on the grant before that change (round-robin in each group)
  missed by 377 ps into a bank arbiter's
  pointer and 369 ps into the reservation registers. The layout estimate
  meets with 13 ps to spare. Between registers the unit misses by 95 ps,
  from a bank's check bits into an event queue entry (`make synth-unit
  UNIT=smn_spad` on the landed RTL), a path that the full build meets.
- The grant bound with the room of every port changing from cycle to cycle
  is checked for 40 cycles from reset (`formal_spad_grant_room`), not
  proved, since k-induction at depth 16 did not close on it. With room held
  high it is proved by k-induction (`formal_spad_grant`). The derived worst
  wait of 22 cycles assumes that only the requantizer's writes, the softmax
  unit and the layer-norm unit issue read-modify-writes, and no check holds
  the design to that. The simulation checker checks 32 cycles.
- The error manager's log proof is bounded at 24 cycles, and the step
  window proof takes the presence of each entry from the design's own
  state, as the Formal properties section of the verification plan
  explains.
- The array idles for two cycles at the start of every 64-row tile command,
  because the scratchpad refuses the stream's first two requests of the
  command, whose lane stride differs from that of the request before. In a
  trace of `top_perf_layer` this accounts for 1,531 of the 1,557 idle cycles
  between the first and the last of its 768 commands, and it costs about 125
  cycles in the attention of the target layer.
- The assertion `held_until_taken` of `smn_npu_top_chk` failed in
  `top_queue_full_slverr`, the one test that fills the error manager's queue,
  although the scratchpad's `ev_valid` and `ev_code` were unchanged from the
  cycle with `ev_ready` low to the next. The same property written on the
  port slice held in the same run, so Verilator had taken a stale past value
  of the checker's local wire. The assertion now samples the port slice and
  the test passes. Two other properties of that checker take `$past` of
  its local wires (`abort_has_cause` and `end_leaves_no_event`) and have
  not been rewritten. A search of the other checkers found no `$past` or
  `$stable` of a wire declared in the checker itself.
- `top_psum_drop_phases` reaches a drop only when a drain read of one bank
  and an accumulate read of the other find parity errors in the same cycle,
  since the abort stops the reads within a few cycles of the first fault.
  It moves the start of the planted rows by one row per job and fails if
  none of its four jobs drops a fault. On the landed RTL the second job
  drops one. A read reports one `PSUM_PARITY` fault however many of its
  elements mismatch. The specification leaves open whether each bad element
  is a fault of its own and which column a read with several reports, and
  `top_psum_dropped` accepts either.
- Line coverage counts blocks and case items only. Continuous assignments
  carry no line point, so `smn_npu_top` and much of the datapath are not
  measured by it, and a high figure says less than it would for
  procedural code.
- Layout has been run on eight units, each alone (`make pnr`), two at
  reduced sizes, and not on the block. The scratchpad (157,986 cells, and
  still 166,737 at a depth of 256), the layer-norm unit (157,468), the DMA
  (66,770) and the softmax unit (53,405) are past 40,000 cells and have no
  size parameter that brings them under it. Nine of their modules have been
  laid out alone, but not the rest of them (`smn_layernorm_norm` with its
  lanes, `smn_dma_rd`, the scratchpad banks and ports, and each unit's own
  module), since that needs a layout module by module with the modules
  below kept as blocks. The array is laid out at 8 PEs of 8 multipliers and
  the requantizer at 8 lanes, so the wiring of the default build's 32 lanes
  is not measured.
- Each unit is laid out with the 750 ps port budgets and a minimum port
  delay of 0, against a clock tree of about 200 ps. Inputs that reach
  registers directly therefore take many hold buffers (the accumulator
  grows from 26,242 cells after synthesis to about 55,000 after layout).
  In the block these inputs come from registers on the same tree, where
  far fewer hold buffers are expected, but no layout of the block has
  shown it. The macro models exist at one corner only and are used
  at both.
- The equivalence check of each routed netlist matches registers freely and
  lets the RTL power up in any state. A check from reset alone fails on
  `smn_cmdq`, because synthesis ties bits of registers without a reset that
  are only ever loaded with zero (the low bits of `slot_addr_reg`), while
  the RTL may hold any value there after reset. `tools/README.rst` gives
  the details.
- The gate-level runs use the netlist of the smallest build only, with cell
  models that carry no timing, so they check the netlist's logic but not its
  delays or hold. The default build has not been simulated at gate level.
- `make gls` runs one GEMM test, and it starts from the harness's random
  register values, not from unknown state. Of the other tests of the
  smallest build, 14 passed on the netlist, and the 13 that were compared
  with the RTL took as many cycles there. The three whole-layer tests
  (`top_d256_layer_random`, `top_d256_layer_spill` and
  `top_d256_layer_spill_chunk12`) were not run on it. The start from unknown state is checked with idle inputs only
  (3,000 cycles and two register reads), so an unknown value that a job
  could draw from a register without reset is not looked for.
- The specification gives no minimum length for `rst_n`. The netlist leaves
  reset with known control outputs after one cycle and after eight, which
  the top-level harness holds.
- Synthesis of the smallest build turns 5,589 register bits into constants,
  taking each register that no reset sets to start at its constant value.
  Those bits are known from the start in the gate-level runs although the
  RTL starts them unknown.
- Synthesis warns that the reads of `op_a_reg` and `op_b_reg` in the command
  processor's range check and of `tail_reg` in the scoreboard can index
  past the end of their arrays. RTL simulation gives an unknown value there
  and the netlist any value, so the two can differ if such an index is
  reached. Whether it can be reached has not been checked.
- The bound checkers are not compiled into the gate-level runs, because the
  RTL scopes they bind to are not in the netlist.
- The whole block has not been laid out, so a release is not possible.
