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
- Every read and write error ends its own job with a status code; descriptor
  read and completion write errors halt the engine cleanly.
- A clock gate per unit; no flop outside the front end is clocked while idle.

The specification is `doc/interface.rst`; the unit structure is in
`doc/microarchitecture.rst` and the notes beside it. The review of the plan is
`doc/design_review.rst`, and the protocol models are described in
`doc/models.rst`.

## Running

```
make lint test elab      # lint, every unit and top-level test, the design-read check
make mutants             # the 30 deliberate test bugs against their unit tests
make model               # the Murphi models of the read stream and the append hazard
make synth               # the whole design through synthesis at the slow corner
make test-verilator      # three top-level tests in the Verilator build
make coverage            # line and branch coverage of those three tests (needs lcov)
```

CI (`.ci/run`) installs the Python packages in `dv/requirements.txt`, then runs
`make lint test elab` and `make mutants`. The test suite is described in
`dv/README.rst` and the test plan in `doc/test_plan.rst`.

The tools and their versions are listed in `tools/README.rst`.

## Results

Standard job: 8,192 pages, k = 256, four heads, 300-cycle memory, no
backpressure, measured by the testbench's own monitors (`make top-standard`).

| Figure | Target | Measured |
|---|---|---|
| Doorbell to completion record | at most 115,000 cycles | 102,323 cycles |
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
(`make test-topk`); a page's probabilities are ready 39 cycles after its last
logit against a budget of 64 (`make test-softmax`).

### Power

`make power` runs static timing's `report_power` (OpenSTA) on the synthesized
netlist with the slow-corner libraries and the constraints of `make synth`.
Its activity comes from three VCDs of the standard job in RTL simulation, one
static timing run each (about 40 minutes and 5 GB a run):

| VCD | Cycles | Pins annotated | Pins propagated |
|---|---|---|---|
| Whole run, top-level ports and nets | 0 to 102,752 | 1,339 | 3,840,218 |
| Pass-1 window, every signal | 30,000 to 31,999 | 158,442 | 3,683,115 |
| Pass-2 window, every signal | 85,000 to 86,999 | 158,442 | 3,683,115 |

Only leaf pins and top-level ports take an annotation, and the netlist's
register outputs are unnamed nets. In the whole-run file the 1,339 port bits
are therefore the only annotations, and the activity of every register and
gate is propagated from them by the tool, which is a rough estimate. For the
windows, a script in `tools/` renames each register bit of the RTL dump to the
output pin of the register cell that carries its name. It finds 157,103 of the
163,014 registers. The other 5,911 are bits of unpacked arrays that the dump
does not hold (the heap levels' entries and two softmax queues), and they are
propagated like the gates.

| Group (mW) | Whole run, ports only | Pass-1 window | Pass-2 window |
|---|---|---|---|
| Sequential | 3.334 | 10.525 | not finished |
| Combinational | 1.237 | 41.708 | not finished |
| Clock | 0.274 | 0.274 | not finished |
| Macro | 1.146 | 1.189 | not finished |
| Total | 5.988 | 53.682 | not finished |
| of which leakage | 2.343 | 2.358 | not finished |

The whole-run figure is well below what the job draws. Its propagated
activity inside the units is close to zero (the multiply array shows no
switching power at all), so it rests mostly on leakage and on the clock pins
of the flops, and it should not be quoted as the job's power. In the pass-1
window the multiply array draws 47.8 mW of the 53.7 mW. The pass-2 window's
report has not been produced yet, so there is no figure for it and no
job-average figure weighted by the two passes.

The figures leave out the clock tree and wires, which do not exist before
layout (the clocks are ideal and loads are pin capacitance only), and the
leakage and clock power between jobs. The unit clocks are the outputs of the
clock-gate cells, so the gated clocks are counted from the latched enables.
The SRAM macros' outputs have no function in their libraries and take the
tool's default activity (a tenth of the clock rate). Slow-corner libraries
give more delay and less leakage than typical ones.

## Known issues

- Timing at 400 MHz is not closed in the synthesis path report. `make synth`
  passes its gate, the tool's estimated slack after layout (+2.5 ps), but the
  path report of the mapped netlist, before buffering and sizing, shows
  −340 ps in a lane multiplier's rounding stage and negative slack in the
  walker, top-k, softmax and output units too (best whole-design figure over
  two rounds of RTL fixes: −262 ps). `syn/README.rst` has the paths.
- Layout (`make pnr`), the equivalence check of a netlist against the RTL and
  a simulation of the synthesized netlist have not been run. The whole design
  is about 890,000 cells after synthesis, and the multiply array and output
  unit are each over 40,000 cells alone, so layout must run at reduced sizes.
- The power report covers the pass-1 window and the whole run at the ports
  only; the pass-2 window and a job average have not been produced (see
  Power above).
- Line and branch coverage (`make coverage`, three tests only) is 97.1% of
  lines and 92.3% of branches, with the top-k selector (80.5%) and the front
  end (89.6%) under 90% of branches; no exclusion has been written and the
  test plan's cover points are not yet counted against a goal. Coverage is not
  run in CI.
- No formal proofs (SymbiYosys) have been written yet.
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
- `ERR_INFO.JOB` reads 0 for write errors, because write requests carry no
  job tag.
- The shared FIFO cell (`shr_fifo`) has its own test but no unit uses it;
  each unit keeps a queue shaped to its own handshake.

