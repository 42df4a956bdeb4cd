# Shrike-ATTN

Shrike-ATTN is a sparse decode-attention engine for long contexts, written in
SystemVerilog for one 400 MHz clock on ASAP7. For each KV head it scores up to
8,192 pages of 16 tokens from per-page key bounds, keeps the best k pages plus
page 0 and the four most recent, and runs exact BF16 attention with FP32
accumulation over only those pages for up to four query heads. Append jobs
fold a new key into its page's summary.

```
                 APB            AXI4 manager (512-bit data, 40-bit address)
                  |                  |
           +------+-----+     +------+------+      +-----------+
   irq <---| front end  |<--->| AXI engine  |<---->|  walker   |<--+
           | regs, jobs |     | ROB, writes |      |           |   |
           +-----+------+     +------+------+      +-----+-----+   |
                 | job table         | query, summary,   | summary |
                 v                   | K, V, end         | writes  |
                                     v                   |         |
                              +-------------+  scores  +-+------+  |
                              | multiply    |--------->| top-k  |--+ scan
                              | array       |          +--------+
                              +--+-------+--+
                          logits |       ^ probabilities
                                 v       |
                              +----------+--+  sums   +---------+
                              |  softmax    |-------->| output  |--> writes
                              +-------------+         +---------+
```

## Features

- Descriptor and completion rings in memory, four jobs in flight, a level
  interrupt with per-cause enables, error capture and performance counters
  (APB4, register header in `sw/shr_attn_regs.h`).
- Pass 1 scores every non-forced page from its 512-byte key summary at one
  summary beat a cycle; a pipelined heap keeps the k best (k up to 256, ties
  to the lower page); the pages are set in a bitmap and scanned in order.
- Pass 2 reads K and V of the selected pages in the order K(0), K(1), V(0),
  K(2), V(1) and so on, with the softmax of page p overlapped with V(p−1) and
  K(p+1); FP32 probabilities, integer running maximum, exp2 by table and
  polynomial, one rounding to BF16 at the output.
- One ordered read stream through a 32 KB reorder buffer (64 slots of 8 beats
  on four SRAM macros), taking R beats out of order and interleaved across IDs.
- Append jobs with a read-modify-write of the summary and a four-entry hazard
  table against every summary read.
- Every read and write error ends its own job with a status code, and the
  error capture names the failing job; descriptor read and completion write
  errors halt the engine cleanly.
- A clock gate per unit; no flop outside the front end is clocked while idle.

The specification is `doc/interface.rst`; the unit structure is in
`doc/microarchitecture.rst` and the unit notes beside it. The review of the
plan is `doc/design_review.rst`, the protocol models are described in
`doc/models.rst`, the proofs in `doc/formal.rst` and the test plan with its
cover points in `doc/test_plan.rst`.

## Running

```
make lint test elab      # lint and formatting, every unit and top-level test, the design-read check
make mutants             # the 30 deliberate test bugs against their tests
make formal              # the proofs at small sizes
make coverage            # line, branch and cover-point coverage of the whole top-level suite
```

CI (`.ci/run`) installs lcov and the Python packages in `dv/requirements.txt`,
then runs these four commands. The test suite is described in `dv/README.rst`.

Outside CI:

```
make model               # the Murphi models of the read stream and the append hazard
make synth               # the whole design through synthesis at the slow corner
make pnr                 # each unit through layout at both corners
make eqcheck             # each unit's synthesized netlist against its RTL
make eqcheck-routed      # each unit's routed netlist against its RTL
make gls-smoke gls-reset # the synthesized netlist in simulation, and leaving reset from X
make power               # report_power of the standard job's windows
```

The tools, their versions and which one runs each step are listed in
`tools/README.rst`; constraints and results of synthesis, layout,
equivalence and power are in `syn/README.rst`.

## Results

### Standard job

8,192 pages, k = 256, four heads, 300-cycle memory, no backpressure, measured
by the testbench's own monitors (`make top-standard`).

| Figure | Target | Measured |
|---|---|---|
| Doorbell to completion record | at most 115,000 cycles | 102,330 cycles |
| Cycles with a read beat, pass 1 | at least 90% | 99.60% |
| Cycles with a read beat, pass 2 | at least 85% | 98.30% |
| Bytes read over summaries, selected pages and block table | within 1% | 0.228% over |
| Page selection | equal to the model | equal (261 of 261) |
| Outputs within one BF16 ulp of float64 attention | at least 99.5% | 100.000% |
| Largest output error | at most 4 ulp | 0.50 ulp |
| Operand-register loads per valid array beat | at most 1.02 | 0.9998 |
| Unit clock edges while idle | none | 0 |

Other figures, which have no target: consecutive appends to different pages
are 334 cycles apart at 300-cycle read latency (`make top-append-spacing`); the
selector's last page leaves 370 cycles after the last score for k = 256
(`make test-topk`); a page's probabilities are ready 41 cycles after its last
logit against a budget of 64 (`make test-softmax`).

### Verification

| Check | Make target | Result |
|---|---|---|
| Unit and top-level tests, directed and constrained random | `make test` | all pass |
| Deliberate test bugs | `make mutants` | 30 of 30 killed |
| Proofs (seven unbounded, two bounded, two covers) | `make formal` | 10 of 10 |
| Lines, all units | `make coverage` | 99.4% (2,503 of 2,519) |
| Branches, all units | `make coverage` | 98.5% (2,264 of 2,298) |
| Cover-point bins at their goals | `make coverage`, `make test` | 126 of 126 |

Every unit is above 90% of its lines and branches; the lowest is the multiply
array's branches at 95.0%. Two default arms of state machines are excluded,
each with its reason in `dv/coverage/exclusions.txt`.

### Implementation

Synthesis (`make synth`) builds the whole design at the slow corner, and the
target fails on a negative slack in the path report at 2,500 ps with 50 ps of
clock uncertainty.

| Figure | Result |
|---|---|
| Cells | 970,322 |
| Registers | 191,890 |
| Area | 147,618 um² with 4 × fakeram7_256x256 and 2 × fakeram7_128x64 |
| Worst slack of the path report | +9.1 ps, in the multiply array's pass-1 reduction tree |

Layout (`make pnr`) runs the units one at a time at the slow (WC) and fast
(BC) corners at 2,500 ps. Slacks are in picoseconds after routing and
extraction.

| Unit | Size | Cells | Setup WC | Hold WC | Setup BC | Hold BC | DRC |
|---|---|---|---|---|---|---|---|
| Front end | full | 17,533 | +511.4 | +44.9 | +604.0 | +18.9 | 0 |
| Page walker | full | 64,479 | +577.9 | +38.8 | +852.8 | +16.0 | 0 |
| AXI engine | full | 68,233 | +763.6 | +27.0 | +863.0 | +10.6 | 0 |
| Top-k selector | full | 34,817 | +440.2 | +41.2 | +869.7 | +18.1 | 0 |
| Softmax unit | full | 75,133 | +429.1 | +55.7 | +831.6 | +18.6 | 0 |
| Output unit | full | 306,823 | +508.5 | +14.8 | +846.0 | +10.7 | 0 |
| Multiply array | 2 of 4 heads | 261,012 | +673.8 | +18.9 | +828.3 | +13.6 | 0 |

Every net of every unit is routed. The multiply array is laid out with two of
its four heads of lanes (the parameter `BUILT_HEADS`), because at full size
the router needed more memory than the build machine has. These runs took unit
netlists synthesized before the synthesis settings of `make synth` were
added, and have not been repeated with them.

The equivalence checker proves every unit's synthesized netlist equal to its
RTL (`make eqcheck`), and the routed netlists of the front end, walker, AXI
engine and top-k selector (`make eqcheck-routed`). The softmax and output
units' routed netlists were proved for their layouts before the last
arithmetic-cell changes, and their current layouts have not been proved. The
synthesized netlist of the whole design runs the smoke job in simulation with the same result as
the RTL (`make gls-smoke`), and started from unknown state it leaves reset
with every control output known (`make gls-reset`).

### Power

`make power` runs OpenSTA's `report_power` at the slow corner on each unit's
module of the `make synth` netlist, with every register and port annotated
from three windows of the standard job in RTL simulation (1,000 cycles in
pass 1, 1,000 in pass 2, and 32 idle cycles after the completion interrupt,
with every unit clock stopped). The job average weights the windows by the
job's measured cycles: 66,268 in pass 1, 34,199 in pass 2, and the other 1,863
at idle power. Clock tree and wires are not in these figures. Figures in mW:

| Unit | Pass 1 | Pass 2 | Idle | Job average |
|---|---|---|---|---|
| Multiply array | not finished | not finished | not finished | — |
| Output unit | 18.85 | 35.05 | not run | — |
| Softmax unit | 5.78 | 7.37 | 0.128 | 6.21 |
| AXI engine | 11.49 | 11.44 | 0.617 | 11.27 |
| Page walker | 5.17 | 5.10 | 0.107 | 5.05 |
| Top-k selector | 5.25 | 5.27 | 0.320 | 5.17 |
| Front end | 1.39 | 1.40 | 1.39 | 1.39 |

There is no total for the whole engine yet (see the known issues);
`syn/README.rst` has the method and what each figure annotates.

## Known issues

- The timing margin is thin. `make synth` passes with +9.1 ps in the
  multiply array's pass-1 reduction tree, so a small change there can fail
  the gate. Synthesis builds the paths between registers for 85% of the
  period to reach this, while the constraints keep 2,500 ps; with the tool's
  default settings the path report of an earlier build was −306 ps.
- The multiply array is laid out at two of its four heads, not at full size.
  Its routed netlist, and the current routed netlists of the softmax and
  output units, have not been proved equal to their RTL. Layout and the
  equivalence proofs ran on unit netlists synthesized before the synthesis
  settings of `make synth`, and have not been repeated with them.
- The units have not been assembled into one layout, so the paths between
  units are covered only by the port budgets of the constraints. No DRC or
  LVS deck has been run on the GDS beyond the router's own checks.
- There is no equivalence proof of the top level (the reset synchronizer,
  the unit clock gates and the wiring between units), because synthesis
  reshapes the ports of the kept units.
- The gate-level runs are functional only (no cell delays) and cover the
  smoke job and the reset bench. The bound checkers are left out of netlist
  runs, because their targets' internal signals are gone.
- The power figure of the standard job is incomplete, so `make power` fails.
  One `report_power` on the multiply array (465,000 cells, about half the
  design) did not finish within 17 minutes, and the output unit's idle window
  has not been run, so there is no total and no job average for the engine.
- Two proofs are bounded. The reorder buffer is proved for 16 cycles at 2
  slots (an unbounded run at 4 slots gave no answer in 9 minutes), and the
  heap for 20 cycles over its first three levels only, because the top-k
  package fixes the heap at 256 entries. The simulation's heap-order
  assertion reads only the flop levels, not the SRAM level and the leaf.
  The front end's dispatch order is checked in simulation only.
- The multiply array has 31% more registers and the output unit 16% more than
  before the timing work, from the lane multiplier's extra stages and the
  adders' round stage, which costs power.
- Under Verilator a `dist` bucket is drawn before the other constraints are
  solved, so many random draws fail there and are drawn again, and the random
  tests draw other values for the same seed than in the simulator.
- The top-k unit testbench hangs under Verilator in its back-to-back score
  mode. It runs in the simulator only, and coverage does not use it.
- The read-error tests compare `ERR_INFO.JOB` only in the random-mix tests;
  completion-write and descriptor-read errors, which halt the engine, are
  covered by directed tests and are not drawn at random.
- The heap takes an operation every four cycles, not every two as planned,
  because its largest level sits in a one-port SRAM macro that needs two reads
  and a write per operation. Scores arrive at most one per eight cycles, so
  the rate is not reduced.
- Streams of one-beat reads are bounded by the 64 reorder-buffer slots: at
  300-cycle latency they deliver a beat on about a fifth of the cycles. The
  block's own one-beat reads (descriptors and pass-2 block-table beats) are
  spread among eight-beat bursts, so the targets are met.
- After a failed attend, the next job's products wait in the output unit until
  the failed job's running sums have arrived and been dropped, so error
  recovery costs a few cycles more than a clean job boundary.
