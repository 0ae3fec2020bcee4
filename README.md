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
   +----------+    +-----------+    | tile loops, |    | 32 rd, 32 wr, |
                                    | scoreboard  |    | CRC-32        |
   +------------+                   +--+-------+--+    +-------+-------+
   | smn_errmgr |  events, abort,      |       |               |
   | fault log  |  write gate, retry   |tiles  |contexts       |
   +------------+               +------+---+ +-+-----------+   |
                                | smn_array| | smn_requant |   |
                                | 32 x 32  | +------+------+   |
                                +----+-----+        |          |
                                     | rows  +------+----+     |
                                     +------>| smn_accum |     |
                                             +-----------+     |
   +-------------------------------------------------------------+--+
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
- Error manager that classifies every fault, closes the write gate, drains
  the engine and retries from the last layer boundary.

The interface is specified in [doc/interface.rst](doc/interface.rst). The
architecture, the internal unit contracts, the programming model and the
design review are in [doc/](doc/). The register header for software is
[include/smn_regs.h](include/smn_regs.h).

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint test elab && make mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build with the checkers; waivers with reasons are in `rtl/lint/verilator.vlt` |
| `make test` | every unit and top-level test on Verilator with assertions, from random initial state; the `SIM` setting given in `tools/README.rst` runs them on the project's simulator |
| `make elab` | synthesis lint of every shipped build, refusing latches, loops, undriven and multiply driven nets |
| `make mutants` | the committed one-line RTL faults of each unit whose tests pass, each against the test that must catch it |
| `make synth` | synthesis of the default build at the slow corner (not in CI) |

The tool-specific commands are in [tools/](tools/README.rst). The shipped
builds are listed in `rtl/build_*.f`.

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| array busy in the projection and feed-forward GEMMs of the target layer, 200-cycle memory, X, Y and residual in different groups | 94.8% of GEMM cycles (49,152 of 51,872) | at least 85% | `make test`, test `top_perf_layer` |
| the same with X, Y and residual in one group | 90.2% (49,152 of 54,515) | at least 85% | `make test`, test `top_perf_layer_shared` |
| job cycles of those six GEMMs with their loads and stores (no attention, no layer norm) | 63,991 (68,976 in one group) | whole layer in at most 64,000 | `make test`, tests `top_perf_layer`, `top_perf_layer_shared` |
| array rows per cycle, back-to-back passes, every mode and size | 1.000 | 1 | `make test`, tests `array_throughput_*` |
| memory port, 200-cycle latency | 32 reads and 32 writes in flight, one beat per cycle each way | 32 of 256 bytes, 12.8 GB/s | `make test`, tests `dma_outstanding_*` |
| fault logged after an AXI SLVERR, engine drained, next job bit-exact | logged within 5 cycles of the response, drained in 71 to 109 cycles | within 2,000 cycles | `make test`, test `top_slverr_read` |
| softmax and layer norm of the reference model against float64 | worst 0.86 LSB and 0.5 LSB, every element inside | 2 LSB and 1 LSB for 99.9% | `make test`, test `model_selftest` (the units are not built) |
| default build at the slow corner, 2.5 ns | +26 ps by the layout estimate, -270 ps with ideal unbuffered nets | no negative slack | `make synth`, see `syn/README.rst` |
| cells and macros of the default build | 492,501 cells, 130 `fakeram7_2048x39`, 42 `fakeregfile_64x64` | | `make synth` |
| one-line RTL faults (30 drawn across eight units, 15 in control logic) | 28 killed, 2 survivors waived with reasons | every one killed or proved equivalent, at most two waived | `make mutants`, tables in `dv/mutants/` |

Layout (`make pnr`), equivalence checking, coverage and formal proofs have not
been run yet.

## Known issues

Each line is a failing test, a missed target or a feature not yet built.

- Softmax and layer norm units are not built. QK, AV, SOFTMAX and LAYERNORM
  instructions are rejected with `NOT_BUILT`, although the array computes
  both 8x8 modes and the model holds all four steps.
- The target layer cannot be run, because attention and layer norm are not
  built. Its six GEMMs with their loads and stores take 63,991 cycles, which
  leaves 9 of the 64,000 for attention (about 4,400 by the budget) and
  the layer norms (about 1,100), so the layer target is expected to be missed
  as the design stands. In-order dispatch holds the next load and weight
  prefetch behind a waiting STORE (about 1,000 cycles at each GEMM boundary),
  the DMA takes one load command at a time, and the last bank of each GEMM
  drains in about 150 cycles instead of the planned 85. Since passes wait
  for their write acknowledgements and the scratchpad decides its grants a
  cycle ahead, the six GEMMs take 1,586 more GEMM cycles (array busy 97.7%
  before, 94.8% now) and 2,774 more job cycles. How much of it each change
  adds, and where the cycles are lost, has not been measured.
- With ideal unbuffered nets, synthesis of the scratchpad alone shows the
  path from a request address through the reservation of the next cycle's
  banks (`u_grant.resv_valid_reg`) missing by up to 591 ps under the 750 ps
  input budget. The ready outputs themselves miss by at most 61 ps there.
  The layout estimate meets with 15 ps to spare.
- `top_gemm_random_seed2` fails. Its generator draws a GEMM whose weight
  sub-stage (four blocks of 42,624 bytes) does not fit a 128 KiB weight half,
  which design and model both reject with `NO_FIT`, while the test expects the
  job to pass. The generator must cap the blocks per sub-stage.
- Two mutants survive and are waived in `dv/mutants/waived.txt`. No test yet
  puts parity faults on the accumulate read and the drain read in one cycle,
  and no test checks that a step independent of a LOAD overlaps it.
- Coverage, formal proofs, layout, equivalence checking and the gate-level
  test are not in place yet, so a release is not possible.
- The error manager's event queue holds four bundles. Two units raising
  events every cycle for more than about five cycles would overflow it. An
  assertion watches for it, and no case that does it is known.
- The command queue has no abort input. The error manager holds the abort
  back while a descriptor is being fetched, so a job-fatal event from another
  unit during that fetch would let the job start under abort (an assertion
  watches for it).
- Synthesis slack comes from the tool's layout estimate only. With ideal
  unbuffered nets the requantizer lanes miss by up to 270 ps, and hold is not
  timed before layout.
