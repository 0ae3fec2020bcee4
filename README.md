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
| array busy in the projection and feed-forward GEMMs of the target layer, 200-cycle memory, X, Y and residual in different groups | 99.5% of GEMM cycles (49,152 of 49,378) | at least 85% | `make test`, test `top_perf_layer` |
| the same with X, Y and residual in one group | 93.1% (49,152 of 52,790) | at least 85% | `make test`, test `top_perf_layer_shared` |
| job cycles of those six GEMMs with their loads and stores (no attention, no layer norm) | 53,891 (62,128 in one group) | whole layer in at most 64,000 | `make test`, tests `top_perf_layer`, `top_perf_layer_shared` |
| the target layer (sequence 64, hidden 256, feed-forward 1,024, 4 heads), 200-cycle memory | 62,371 cycles from the doorbell to the completion record | at most 64,000 | `make test`, test `top_layer_target` |
| attention of the target layer, QK, SOFTMAX and AV of 4 heads | 7,005 cycles (a job of the 12 steps, 7,646, less an empty job, 641) | about 4,400 by the budget | `make test`, test `top_attn_cycles` |
| softmax of the design against float64 | worst 0.827 LSB, every element inside | 2 LSB for 99.9% | `make test`, test `top_softmax_accuracy` |
| layer norm of the design against float64, 217,088 outputs over H of 64 to 1,024 | worst 0.500 LSB, every element inside | 1 LSB for 99.9% | `make test`, test `top_layernorm_accuracy` |
| array busy in the projection and feed-forward GEMMs of the whole target layer | 95.5% of GEMM cycles (49,152 of 51,492) | at least 85% | `make test`, test `top_layer_target` |
| array rows per cycle, back-to-back passes, every mode and size | 1.000 | 1 | `make test`, tests `array_throughput_*` |
| memory port, 200-cycle latency | 32 reads and 32 writes in flight, one beat per cycle each way | 32 of 256 bytes, 12.8 GB/s | `make test`, tests `dma_outstanding_*` |
| fault logged after an AXI SLVERR, engine drained, next job bit-exact | logged within 5 cycles of the response, drained in 71 to 109 cycles | within 2,000 cycles | `make test`, test `top_slverr_read` |
| fault logged after its cause (the bit flip, the block's last beat, the error beat or write response), for a double-bit error, a CRC mismatch and read and write SLVERR at four random places each, then the port quiet and the retry and next job bit-exact | worst 139, 8, 5 and 4 cycles to the log entry, port quiet 42, 87, 202 and 63 cycles after it | within 2,000 cycles | `make test`, test `top_recovery` |
| softmax and layer norm of the reference model against float64 | worst 0.86 LSB and 0.5 LSB, every element inside | 2 LSB and 1 LSB for 99.9% | `make test`, test `model_selftest` |
| softmax unit, cycles per 64-key row over a 512-row step, port always ready | 4.15 (4.00 in steady state) | at most 8 | `make test`, test `softmax_throughput` |
| layer-norm unit alone, elements per cycle with an always-ready port, H of 64, 256 and 1,024 | 32.0 sustained at each (29.7, 31.0 and 30.8 over whole steps of 512, 512 and 256 rows with the gamma and beta load, fill and drain) | 32 for H of 256 and more | `make test`, test `ln_throughput` |
| layer-norm unit alone at the slow corner, 2.5 ns | +26 ps by the layout estimate, -113 ps with ideal unbuffered nets, 129,016 cells, 16 `fakeregfile_64x64` | no negative slack | `make synth-unit UNIT=smn_layernorm` |
| default build at the slow corner, 2.5 ns, before softmax and layer norm were placed | +26 ps by the layout estimate, -270 ps with ideal unbuffered nets | no negative slack | `make synth`, see `syn/README.rst` |
| cells and macros of the default build, before softmax and layer norm were placed | 492,501 cells, 130 `fakeram7_2048x39`, 42 `fakeregfile_64x64` | | `make synth` |
| one-line RTL faults (30 drawn across eight units, 15 in control logic) | 28 killed, 2 survivors waived with reasons | every one killed or proved equivalent, at most two waived | `make mutants`, tables in `dv/mutants/` |

Layout (`make pnr`), equivalence checking, coverage and formal proofs have not
been run yet.

## Known issues

Each line is a failing test, a missed target or a feature not yet built.

- Some QK and AV steps that run across a group boundary of the default
  build, which is legal there, stop the simulation on a checker.
  `top_attn_group_cross` with `+step=4` (QK with K from 0x9FF40, pitch 128,
  1 row of Q) fails `a_row_exists` of the scratchpad checker on port 1, and
  with `+step=5` (AV with P from 0x5FF00, pitch 32, 24 rows) fails
  `a_row_exists` on port 0. `top_attn_nofit` fails the first way in its QK
  with K near the last row of group 3 (`+step=2`). `top_attn_random_seed4`
  meets the second way in an ordinary program: its first job (L 512, hidden
  64, one head) keeps its 256 KiB of scores in groups 6 and 7, and the run
  stops on `a_row_exists` on port 0 during that job. Scores of more than
  128 KiB (L of 363 and more) always span two groups. The cause is the window read below. Q,
  S, V and O across the boundary match the model, and so do SOFTMAX and
  LAYERNORM across it.
- The array reads a head's rows in QK and AV as 32-byte or 64-byte windows
  from the 8-byte boundary below each row's address, so it reads up to 60
  bytes past the head. When a head ends near the end of the last built row
  of a group, the window wraps into a row that does not exist, which an
  assertion of the scratchpad reports, and a double-bit error in the extra
  bytes raises a fault that the step does not depend on. The command
  processor passes such steps, since the specification allows them.
- Attention of the target layer takes 7,005 cycles against about 4,400 in
  the budget, although the whole layer meets its target. The last bank of
  each GEMM drains in about 150 cycles instead of the planned 85, which a
  GEMM that depends on the one before it waits for.
- Two mutants survive and are waived in `dv/mutants/waived.txt`. No test yet
  puts parity faults on the accumulate read and the drain read in one cycle,
  and no test checks that a step independent of a LOAD overlaps it.
- Coverage, formal proofs, layout, equivalence checking and the gate-level
  test are not in place yet, so a release is not possible.
- Only the command queue holds its events until the error manager takes
  them. The command processor, DMA, scratchpad and accumulator still raise
  one-cycle events, so two of them raising events every cycle for more than
  about five cycles would fill the manager's queue, and an event it refused
  then would be lost. The top-level checker flags a refused event that its
  unit does not hold, and no case that does it is known.
- The scratchpad has no `idle` output, no dropped-event count and no error
  rewrite port yet. The error manager's inputs for them are tied at the top,
  so a drain does not wait for the scratchpad's own pipeline and the words of
  a double-bit error are not rewritten before the retry.
- A scratchpad request window that crosses a group boundary wraps to row 0
  of the same group instead of row 0 of the next group, so its bytes past
  the boundary are read or written in the wrong place. A tensor row that
  straddles a boundary between two groups meets this in the requantizer's
  64-byte writes, the layer-norm unit's 64-byte requests and shifted 32-byte
  windows. Nothing rejects such a placement and no test makes one.
- `top_rst_n_midjob` fails. With a register access being answered,
  `s_axil_bvalid` and `s_axil_rvalid` are still high in the cycle `rst_n`
  falls, where every ready and valid output must be low.
- `top_late_qk_end` and `top_late_qk_boundary` fail. A double-bit error found
  by the read-modify-write of a QK step's last partial S word is logged as
  secondary after END, and the job retires `OK` with the other bytes of that
  word zeroed. With BOUNDARY after the QK the fault is logged in time, but the
  retry starts after the BOUNDARY, so the zeroed bytes are stored.
- `top_recovery_ecc` fails. Of 64 double-bit errors planted one by one in
  GEMMs' X words, the one at 0x40680 (cycle 36447) trips the scratchpad's
  `a_request_held` assertion on port 1 at cycle 36572, before the fault is
  logged. `top_recovery` with seed 4 and `top_error_rewrite` with seed 3 meet
  the same.
- `top_subword_heads` fails. An AV step with V and O at an odd head's
  columns (hidden 192, 16 heads, head 11, L 30) meets a double-bit error
  planted in a partial O word (0x48740) and trips the scratchpad's
  `a_request_held` assertion on port 3 at cycle 2837, before the fault is
  logged. Without the error the step matches the model.
- `top_fault_accounting` fails. Of four double-bit errors in one 32-byte
  request of the array, one is logged and the other three are neither logged
  nor counted in `FAULT_DROPPED`.
- Synthesis slack comes from the tool's layout estimate only. With ideal
  unbuffered nets the requantizer lanes miss by up to 270 ps, and hold is not
  timed before layout.
