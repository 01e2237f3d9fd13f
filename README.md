# Raipur-ATTN

Raipur-ATTN is a paged-attention decode engine for grouped-query attention.
One job runs the decode step of one sequence for one KV head: it takes the
queries of up to 8 query heads, reads every key and value of the job's token
range through a page table of 16-token pages, and writes a normalized BF16
output or an FP32 partial result. A merge job combines up to 16 partials, so
a long sequence can be split across several copies of the engine.

```
            APB                                        irq
             |                                          ^
   +---------v---------+  read job  +-------------+     |
   | rpa_cmd_frontend  |----------->| page walker |     |
   | regs, 16-entry    |            +--+-------^--+     |
   | queue, status     |   read cmds   |       | table  |
   +---------+---------+               v       |        |
             | compute job   +---------------------+    |
             |               | rpa_kv_reader       |<====== AXI4 read, 256 bit
             |               | 32-slot ROB, 8 IDs, |    |
             |               | K and V staging     |    |
             |               +--+--------+------+--+    |
             |           query, | K pages| V    | partials
             v              K   v        | pages v      |
   +-----------------+ scores +------------+  +---------+-------+
   | rpa_score_unit  |------->| rpa_softmax|  | rpa_merge_wb    |=====> AXI4 write, 256 bit
   | 128 multipliers |        +--+------+--+  +--^----------^---+
   +-----------------+   P tiles |      | m, l   |          |
                                 v      +--------+          |
                        +-------------------------------+   |
                        | rpa_value_acc                 |---+
                        | 128 multipliers, FP32 acc RAM |
                        +-------------------------------+
```

## Features

- One KV head per job, shared by 1 to 8 query heads; head dimension 64 or 128.
- FP8 (E4M3) or BF16 keys and values, BF16 queries, FP32 accumulation, BF16
  output. Every dot product is an exact aligned fixed-point sum rounded once,
  and a score is kept in fixed point with 24 fraction bits.
- Online softmax in base 2 with an integer running maximum, so every rescale
  is an exact power of two, and 24-bit probabilities from a table and a cubic
  polynomial. NaN and infinity follow one rule in every unit.
- Block table read ahead of use; token ranges and sliding windows may start
  and end inside a page; two table entries may name one physical page.
- One 256-bit AXI4 read port with up to 32 bursts in flight on 8 IDs, and a
  reorder buffer that releases in issue order into K and V staging rings.
- Partial results (m, l and the unnormalized output) and a merge of up to
  16 partials.
- APB4 register file, 16-entry descriptor queue, per-job status and error
  codes, completion and error interrupts, performance counters. The C
  register header is `sw/include/rpa_regs.h`.
- Synchronous reset; no port accepts a transfer in reset.

## Layout

| folder | content |
|---|---|
| `rtl/` | RTL, one module per file; `rpa.f` (synthesis), `rpa_sim.f` (with bound checkers), `rpa_macros.f` (macro model) |
| `dv/model/` | bit-exact C++ reference model, DPI exports, float64 accuracy check |
| `dv/tb/`, `dv/tests/` | top-level testbench and tests |
| `dv/unit/` | unit testbenches |
| `dv/formal/` | SymbiYosys proofs of the reorder buffer, the staging ring, the AR side of the read engine, the write master, the APB slave and the descriptor queue |
| `dv/gate/` | gate-level checks of the synthesized netlist |
| `dv/coverage/` | coverage build, cover points, exclusions |
| `dv/mutants/` | table of deliberate test bugs, its draw script and runner |
| `doc/` | interface, numerics, microarchitecture, verification plan, review table, known issues |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/include/` | register header |

## Running the checks

The test command is:

```
make -j4 lint elab test formal coverage mutants
```

`lint` runs Verilator `-Wall` and slang on every shipped build, `elab` reads
the design into Yosys, checks for latches, loops and driver faults, and
makes sure that Verilator, slang and Yosys refuse the score unit and the
value accumulator at an illegal lane count (48), `test`
runs the unit and top-level tests, `formal` the six proofs of the
verification plan (section Proofs), `coverage` the coverage build and cover points, and
`mutants` the table of deliberate test bugs. `make synth` (about half an
hour) synthesizes and times the full design, `make synth-unit
UNIT=rpa_score_unit` one unit alone (minutes), and `make synth-flat` the
flattened design with a trace of the descriptor store outputs. `make pnr`
lays out every unit alone in its wrapper and prints a row per unit: the
front end, the page walker, the KV read engine, the softmax and the merge
and write-back unit whole, the score unit and the value accumulator at 32
of their 128 lanes. A reduced array keeps its control, queues and macros,
but its layout does not show the broadcast wires across the full-width
array nor the maximum tree over 128 lanes. `make pnr-full-rpa_score_unit`
and `make pnr-full-rpa_value_acc` take the two arrays at their shipped 128
lanes through global routing and time them there; neither has been run
yet.
`make gate` runs the job sequence of `top-gate` on the synthesized netlist
under Verilator and a reset from an unknown state under Icarus Verilog 13
(about half an hour).
Every testbench also builds on the macro tiles and models with
`RAM_VIEW=macros`. Verilator 5.052, slang, Yosys
0.69 with `read_slang`, SymbiYosys, Python 3 with NumPy and ml-dtypes 0.6.0
are needed; `.ci/run` installs the Python package.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| read port busy, FP8, d = 128, 4,096 tokens, G = 1 / 2 / 3 / 4 | at least 85% | 98.50% / 98.34% / 98.18% / 98.01% | `make top-perf_port` |
| read port busy, stream of 64 back-to-back 64-token jobs, FP8, d = 128, G = 4 | none | 97.98% | `make top-perf_port` |
| score multipliers busy, FP8, d = 128, G = 8, 4,096 tokens | at least 90% | 96.38% | `make top-perf_mult` |
| score multipliers busy, FP8, d = 64, G = 8 | none | 88.34% (first version 87.7%) | `make top-perf_mult` |
| score multipliers and read port busy, BF16, d = 128, G = 8 | none | 92.92% and 93.06% | `make top-perf_mult` |
| output elements within 2 BF16 ulp of float64 | at least 99.9% | 100% in every test; the worst element is 1.28 ulp in `top-accuracy_gaussian` | `make top-accuracy_recipe top-accuracy_gaussian top-accuracy_channel top-accuracy_subnormal_k top-accuracy_tiny_scores top-accuracy_subnormal_v top-random top-split_merge top-online top-stale_staging top-underflow top-modes top-modes_pairs top-error_points top-error_soak top-error_reset_read top-error_reset_write top-error_reset_irq top-error_reset_descriptor top-bus_edges top-numerics_extremes top-rules top-gate` |
| output elements beyond 4 BF16 ulp | none | none | same |
| standard-cell area, macros excluded | under 50,000 um2 | 48,726 um2 | `make synth` |
| worst setup slack at the slow corner, before placement | at least 222 ps | +265 ps (score unit lane tree); the value accumulator's worst is +338 ps | `make synth` |
| paths from the descriptor store that leave the front end | none | none of 118 endpoints | `make synth-flat` |
| layout: routed, no router violation, no negative setup or hold slack at WC and BC, every analysis of the final report run | every unit | met: every unit passes, the score unit and the value accumulator at 32 lanes; the score unit and the merge and write-back unit on this revision, the KV read engine and the value accumulator on caf004d, the softmax on 03ce800 and the front end and the page walker on a8038b5, with the RTL and settings of this revision (table below) | `make pnr` |
| reorder buffer loses, duplicates or reorders nothing | proof | unbounded proof passes (4 slots, 2 IDs) | `make formal-rob` |
| staging ring slot ownership and write placement | proof | unbounded proofs pass (full size) | `make formal-stage` |
| AR channel rules, burst shape, outstanding bound, slot ownership, `rready` | proof | unbounded proofs pass (issue stage with 4 slots and 2 IDs; reset rules on the full reader) | `make formal-ar` |
| AW, W and B channel rules of the write master, burst order and size, write error flag | proof | unbounded proof passes (shipped widths, k-induction at depth 6) | `make formal-wb` |
| APB wait state, `PSLVERR` cases, no change without an accepted write, staged descriptor decode | proof | unbounded proof passes (k-induction at depth 8) | `make formal-apb` |
| descriptor queue count, refusal at 16, no descriptor lost, duplicated or reordered, merge order | proof | unbounded proofs pass, with a bounded check to depth 20 | `make formal-queue` |
| line and branch coverage of the shipped RTL | at least 90% | 100.0% and 100.0% after 8 listed exclusions (99.2% and 99.0% before), 94 of 94 cover points hit | `make coverage` |
| mutants killed | every one, at most 2 waived | 37 of 38 killed, 1 waived (M26) | `make mutants` |
| FP8, BF16 windowed, partial, merge and read-error jobs on the synthesized netlist, checked against the model | pass | pass (7 jobs, 7,710 cycles; Verilator build 561 s, 4.1 GB; run 2 s) | `make gate` |
| control outputs and registers after a reset from an unknown state, netlist | pass | pass after 132 cycles (Icarus build 66 s, 4.9 GB; run 25 s, 1.7 GB) | `make gate` |

Both busy figures are measured by the testbench from the doorbell to the
interrupt with a 200-cycle memory and randomly scattered pages, and
`CNT_SCORE` must equal the row products derived from the job geometry. The
area per unit, the settings measured and the worst paths are in the
implementation notes (Raipur-ATTN implementation, sections Results,
Area by structure, Worst paths and Layout).

### Layout per unit

`make pnr` lays out each unit alone in its wrapper at 450 MHz (2,222 ps)
and `make pnr-report` prints these rows. Slacks are in ps after extraction;
the clock column is the WC median insertion delay to the unit's
flip-flops, which the partner latency range of the constraints (150 to
280 ps) must bracket. A unit passes when every net is routed, the detailed
router leaves no violation, no setup or hold slack is negative at WC or
BC, and the final report ran extraction and the IR-drop analysis of both
supply nets. A row marked with a revision is of that revision, and the unit's RTL
and settings are those of this one unless the row says otherwise.

| unit | revision | cells | setup WC / BC | hold WC / BC | clock median | hold buffers | result | make target |
|---|---|---|---|---|---|---|---|---|
| command front end | a8038b5 | 10,512 | +340.8 / +545.7 | +65.7 / +15.6 | 164 | 1,995 | pass | `make pnr-rpa_cmd_frontend` |
| page walker | a8038b5 | 15,135 | +544.9 / +960.1 | +54.9 / +9.4 | 162 | 1,492 | pass | `make pnr-rpa_page_walker` |
| KV read engine | caf004d | 45,487 | +403.0 / +605.6 | +52.5 / +13.5 | 254 | 10,359 | pass | `make pnr-rpa_kv_reader` |
| score unit, 32 lanes | this one | 63,670 | +67.9 / +470.1 | +45.6 / +11.0 | 203 | 1,999 | pass | `make pnr-rpa_score_unit` |
| softmax | 03ce800 | 40,516 | +170.9 / +933.9 | +71.9 / +9.8 | 195 | 5,641 | pass | `make pnr-rpa_softmax` |
| value accumulator, 32 lanes | caf004d | 58,006 | +75.7 / +443.9 | +63.2 / +17.0 | 204 | 2,539 | pass | `make pnr-rpa_value_acc` |
| merge and write-back | this one | 40,170 | +191.7 / +547.0 | +65.9 / +22.3 | 202 | 6,383 | pass | `make pnr-rpa_merge_wb` |

## Known issues

See Raipur-ATTN known issues in `doc/`.
