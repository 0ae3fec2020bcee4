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
make COVERAGE=1 lint test elab && make COVERAGE=1 coverage && make formal formal-sim && make mutants
```

The tests run once, built with line and branch coverage, and `coverage`
reads what they wrote.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build with the checkers; waivers with reasons are in `rtl/lint/verilator.vlt` |
| `make test` | every unit and top-level test on Verilator with assertions, from random initial state; the `SIM` setting given in `tools/README.rst` runs them on the project's simulator, and `COVERAGE=1` builds them with line and branch coverage |
| `make elab` | synthesis lint of every shipped build, refusing latches, loops, undriven and multiply driven nets |
| `make mutants` | the committed one-line RTL faults of each unit whose tests pass, each against the test that must catch it |
| `make formal` | formal proofs of the DMA queue, the scratchpad's arbiter, grants and event queues, the error manager's log and write gate and the step window at small sizes, listed in the verification plan under Formal properties; a proof that fails, errors or runs out of time fails the target |
| `make formal-sim` | the same properties as concurrent assertions in the project's simulator, on a random testbench of each formal harness |
| `make coverage` | merges the data that `make COVERAGE=1 test` wrote and reports line and branch coverage of the shipped RTL by unit, with the cover points of the [verification plan](doc/verification.rst); it starts no test, so `make COVERAGE=1 lint test elab coverage` runs each test once, and it fails below 90% lines or branches, on a missed cover point or on missing data |
| `make synth` | synthesis of the default build at the slow corner (not in CI) |
| `make formal-m26` | proof that mutant m26 leaves the scoreboard's outputs unchanged (not in CI) |
| `make pnr` | synthesis, layout at the slow and fast corners and equivalence check of each unit that `syn/README.rst` names, or of one with `UNIT=<module>` (not in CI) |

The tool-specific commands are in [tools/](tools/README.rst). The shipped
builds are listed in `rtl/build_*.f`.

Each build of a test model is compiled once for all the tests that use it,
and a mutant rebuilds only the model of its own test. `.ci/run` on a clean
clone passed in 34 minutes 5 seconds on eight cores and used 189 CPU
minutes, while a synthesis run and `make layer-max` shared the machine for
part of it. A run limited to two cores was stopped unfinished after 38
minutes, so no time on two cores has been measured; the CPU time puts it at
95 minutes or more.

`make formal` proves or checks eight jobs in about five minutes on eight
cores, most of it in the event-queue proof, with the known failure
`formal_spad_grant_room`, and `make formal-sim` takes about five seconds.

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| array busy in the projection and feed-forward GEMMs of the target layer, 200-cycle memory, X, Y and residual in different groups | 96.5% of GEMM cycles (49,152 of 50,917) | at least 85% | `make test`, test `top_perf_layer` |
| the same with X, Y and residual in one group | 90.0% (49,152 of 54,588) | at least 85% | `make test`, test `top_perf_layer_shared` |
| job cycles of those six GEMMs with their loads and stores (no attention, no layer norm) | 53,405 (61,907 in one group) | whole layer in at most 64,000 | `make test`, tests `top_perf_layer`, `top_perf_layer_shared` |
| the target layer (sequence 64, hidden 256, feed-forward 1,024, 4 heads), 200-cycle memory, the program of the programming manual | 59,975 cycles from the doorbell to the completion record | at most 64,000 | `make test`, test `top_layer_target` |
| attention of the target layer, QK, SOFTMAX and AV of 4 heads, in the order and placement of the programming manual | 4,609 cycles | about 4,400 by the budget | `make test`, test `top_attn_cycles` |
| softmax of the design against float64 | worst 0.827 LSB, every element inside | 2 LSB for 99.9% | `make test`, test `top_softmax_accuracy` |
| layer norm of the design against float64, 217,088 outputs over H of 64 to 1,024 | worst 0.500 LSB, every element inside | 1 LSB for 99.9% | `make test`, test `top_layernorm_accuracy` |
| array busy in the projection and feed-forward GEMMs of the whole target layer | 95.5% of GEMM cycles (49,152 of 51,492) | at least 85% | `make test`, test `top_layer_target` |
| array rows per cycle, back-to-back passes, every mode and size | 1.000 | 1 | `make test`, tests `array_throughput_*` |
| memory port, 200-cycle latency | 32 reads and 32 writes in flight, one beat per cycle each way | 32 of 256 bytes, 12.8 GB/s | `make test`, tests `dma_outstanding_*` |
| fault logged after an AXI SLVERR, engine drained, next job bit-exact | logged within 5 cycles of the response, drained in 71 to 109 cycles | within 2,000 cycles | `make test`, test `top_slverr_read` |
| fault logged after its cause (the bit flip, the block's last beat, the error beat or write response), for a double-bit error, a CRC mismatch and read and write SLVERR at four random places each, then the port quiet and the retry and next job bit-exact | worst 133, 11, 6 and 4 cycles to the log entry, port quiet 14, 85, 130 and 47 cycles after it; 64 more double-bit errors logged within 368 cycles (`top_recovery_ecc`) | within 2,000 cycles | `make test`, test `top_recovery` |
| the largest legal layer (sequence 512, hidden 1,024, 16 heads, feed-forward 4,096) by its chunked program, reference model against NumPy | every one of 524,288 outputs equal, in 63 to 91 s of CPU time on one core for the model and NumPy together (two runs on the shared machine) | bit-exact | `make test`, test `model_layer_max` |
| the largest legal layer (sequence 512, hidden 1,024, 16 heads, feed-forward 4,096) by its chunked program on the default build, 200-cycle memory, against the model | bit-exact, 8,117,482 cycles from the doorbell to the completion record, 6,291,456 array rows of GEMMs, 877 s of simulation on the shared machine | bit-exact | `make layer-max` (not in CI) |
| softmax and layer norm of the reference model against float64 | worst 0.86 LSB and 0.5 LSB, every element inside | 2 LSB and 1 LSB for 99.9% | `make test`, test `model_selftest` |
| softmax unit, cycles per 64-key row over a 512-row step, port always ready | 4.15 (4.00 in steady state) | at most 8 | `make test`, test `softmax_throughput` |
| layer-norm unit alone, elements per cycle with an always-ready port, H of 64, 256 and 1,024 | 32.0 sustained at each (29.7, 31.0 and 30.8 over whole steps of 512, 512 and 256 rows with the gamma and beta load, fill and drain) | 32 for H of 256 and more | `make test`, test `ln_throughput` |
| layer-norm unit alone at the slow corner, 2.5 ns | +46 ps by the layout estimate, -130 ps with ideal unbuffered nets (square root), lane products +56 ps, 157,468 cells, 16 `fakeregfile_64x64` | no negative slack | `make synth-unit UNIT=smn_layernorm` |
| default build at the slow corner, 2.5 ns, the landed RTL | +77 ps by the layout estimate, -267 ps with ideal unbuffered nets (from the DMA's load buffer into the scratchpad's reservation registers), then -166 ps and less in the layer-norm square root | no negative slack | `make synth`, see `syn/README.rst` |
| cells and macros of the same build | 842,606 cells (162,153 registers), 130 `fakeram7_2048x39`, 66 `fakeregfile_64x64` | | `make synth` |
| layout of eight units and nine modules of the larger units, each alone (the array at 8 PEs of 8 multipliers, the requantizer at 8 lanes) at WC and BC, 2.5 ns | every net routed, no router violation, worst setup +177 ps (`smn_dma_wr`, WC), worst hold +10.3 ps (`smn_softmax_max`, BC), every routed netlist equal to its RTL | no negative slack, no violation, equal | `make pnr`, see `syn/README.rst` |
| line and branch coverage of the shipped RTL, and the cover points of the verification plan | 99.2% of line points (787 of 793) and 99.0% of branch points (1,442 of 1,456), 37 of 39 cover points hit, the other two listed as known misses | 90% each, every cover point | `make COVERAGE=1 test coverage` |
| one-line RTL faults (36 rows across ten units, 19 in control logic; m09 and m18 left the table when their lines left the design) | 35 killed, 1 survivor (m26) proved equivalent under the decode's ranges and waived | every one killed or proved equivalent, at most two waived | `make mutants` and `make formal-m26`, tables in `dv/mutants/` |

Layout and the equivalence check of the routed netlists run unit by unit
(`make pnr`). `syn/README.rst` names the units, their sizes and their
figures, and the tools are named in `tools/`.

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
- The scratchpad checker's bound of 32 cycles for a grant is derived for
  requests within one group. A request whose window wraps into the next
  group waits to be first in its own group and then keeps the lanes it needs
  in the next group from the other ports, so requests of that group wait for
  it too. No bound has been derived that counts such requests. The bound
  held in every scratchpad test, `spad_carry` included, and in the
  attention, softmax, GEMM, layer and `top_d256` tests.
- Attention of the target layer (QK, SOFTMAX and AV of 4 heads) takes 4,609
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
- No run of `.ci/run` limited to two cores has been completed. The run on
  eight cores took 34 minutes and 189 CPU minutes, above the aim of half an
  hour, so two cores would need 95 minutes or more.
- One mutant, m26, survives and is waived in `dv/mutants/waived.txt`.
  `make formal-m26` proves it equivalent by k-induction, for the scoreboard
  alone with the ranges that the decode gives stated as assumptions. The
  decode itself is not part of the proof.
- Synthesis of the landed default build meets the clock by the layout
  estimate (+77 ps) but misses by up to 267 ps with ideal unbuffered nets,
  from the DMA's load buffer through a scratchpad request into the grant's
  reservation registers, after the wrap of windows into the next group was
  added to the grant. The run before that change missed by up to 208 ps at
  913 endpoints, 886 of them in the layer-norm square root, whose stages each
  hold a 63-bit subtract and a select of about 110 loads. A carry-select
  split and a deferred update of r*V did not help, since synthesis merged
  the parts back into one adder. The others are the scratchpad's
  reservation registers (-77 ps from the error manager, -133 ps from the
  array tile loader in an earlier run), the DMA's time-out ages (-52 ps),
  the command processor's range check (-37 ps), the requantizer's middle
  sum (-24 ps), the accumulator's add stage, the softmax product and the
  layer-norm gamma read (-8 ps or less). These figures move by up to about
  150 ps between runs on unchanged RTL. Hold is not timed before layout.
- With ideal unbuffered nets, synthesis of the scratchpad alone misses by
  up to 394 ps under the 750 ps input budget, from a request address
  through the grant to a bank arbiter's pointer, and by 340 ps into the
  reservation of the next cycle's banks (`u_grant.resv_valid_reg`, 591 ps
  before). About 950 ps of it pass before the grant, in the lane decode and
  the fit test. The ready outputs miss by at most 87 ps there. The layout
  estimate meets with 16 ps to spare. A later pair of runs, before and
  after the pointer rule for ports without room, gave -318 and -430 ps into
  the reservation, -74 and -267 ps to a pointer, +70 and -70 ps at the ready
  outputs, and +2 and +18 ps by the layout estimate. These unit figures
  were taken before the wrap of windows into the next group was added to
  the grant.
- The layer-norm tests do not reach a tie of a negative product (a value
  exactly half way after the shift). A lane that rounds such a tie up
  instead of away from zero passes `ln_random` and `ln_extremes`. The
  rounding of the lanes was compared with the previous lanes outside the
  suite.
- The scratchpad's grant bound of 32 cycles can be broken when a port's
  room changes from cycle to cycle, and room does change that way in the
  block (it follows the requests in flight, the event queue entries and the
  write acknowledgements). The formal job `formal_spad_grant_room` fails: a
  port that is first in round-robin order but lacks room in some cycles keeps
  the arbiter's pointer while a second port keeps its banks busy with
  read-modify-writes, and a third port with overlapping lanes waits 32
  cycles or more. A pointer that stepped past a port without room met the
  bound in the proof but starved ports in `spad_carry`, where wrapped
  requests must stay first until their next-group lanes are reserved, so it
  was taken out again. With every port's room held high the grant
  properties are checked for 34 cycles from reset (`formal_spad_grant`),
  since k-induction no longer closes with wrapped windows.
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
- Two cover points of the verification plan are hit by no passing test, so
  they stand in `dv/known_failures.txt` as `cover_c_event_queue_full` (no
  top-level test fills the error manager's queue) and `cover_c_event_dropped`
  (no top-level test makes the accumulator drop a parity fault). `make
  coverage` reports them and fails on any other missed point. A read reports
  one `PSUM_PARITY` fault however many of its elements mismatch, so a drop
  needs more than one faulty read per cycle for several cycles. The
  specification leaves open whether each bad element is a fault of its own
  and which column a read with several reports, and `top_psum_dropped`
  accepts either. In `top_psum_overlap` and `top_psum_three_sources` the
  requantizer's drain of one bank, the second K chunk's reads of the other
  and the activation stream's double-bit errors overlap, but the abort stops
  the reads after three to eight faults, before a fault is dropped or the
  queue fills.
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
- The gate-level test is not in place yet, so a release is not possible.
