# Shrike-ATTN

Shrike-ATTN is a sparse decode-attention engine for long contexts, written in
SystemVerilog for one 400 MHz clock on ASAP7. For each KV head it scores up to
8,192 pages of 16 tokens from per-page key bounds, keeps the best k pages plus
page 0 and the four most recent, and runs exact BF16 attention with FP32
accumulation over only those pages for up to four query heads. Append jobs
fold a new key into its page's summary. This is release 1.0 of the engine.

The repository also holds two companion blocks, each with its own top:
Shrike-KVQ, an FP8 quantizer for KV-cache pages (`shr_kvq`), and Shrike-TOPP,
a top-p sampler over a logits row of up to 262,144 entries (`shr_topp`). The
three blocks share the cells in `rtl/common` and the testbench pieces in
`dv/common`, and each can be used alone.

## Shrike-ATTN engine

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

### Features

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

## Shrike-KVQ quantizer

The quantizer reads BF16 pages in the engine's frame format and writes each
page as an FP8 frame (E4M3 or E5M2, chosen per job) with one power-of-two
scale for K and one for V and the keys' per-channel minimum and maximum codes
inline. It has the same kinds of port as the engine: one AXI4 manager
(512-bit data, 40-bit addresses, 7-bit IDs), one APB4 subordinate and one
level interrupt, on one clock. This is release 1.0 of the quantizer.

```
              APB                         AXI4 manager
               |              AR                 R               AW, W, B
        +------+------+   +--------+   +----------------+   +----------+
 irq <--| front end   |-->| reader |-->|  page buffer   |   |  writer  |
        | regs, jobs, |   | tables,|   | landing by ID, |   | bursts,  |
        | completions |<--| slots  |<--| 8 half-slots,  |   | B, pages,|
        +------+------+   +---+----+   | maxima         |   | jobs     |
               ^  descriptors ^ free   +-------+--------+   +----+-----+
               |              |                | halves, words   ^
               |              |        +-------v--------+        |
               |              +--------|   quantizer    |--------+
               |                       | scale, lanes,  | headers, beats
               +-- completions, done --| summary        |
                                       +----------------+
```

### Features

- Jobs of 1 to 65,535 pages from two block tables (source and destination),
  descriptor and completion rings, eight jobs in flight, the engine's register
  layout and interrupt causes (register header in `sw/shr_kvq_regs.h`). The
  ring, APB, interrupt, error-capture, clock-enable, halt and job-pointer
  logic is shared with the engine's front end in `rtl/common`.
- Short jobs overlap: up to eight descriptor reads outstanding, block-table
  beats read as source and destination pairs, up to four pairs outstanding
  into a five-entry pair store that always keeps one entry for the head job's
  next beat, and a job's tag freed as soon as its record is passed to the
  writer, before the record's AW.
- One page read beat a cycle: the head job's tables read one pair ahead, each
  half (K or V of a page) read as eight 8-beat bursts into one of eight
  half-slots on sixteen one-port 64 × 256 macros, landing by ID and beat
  count with bursts returned in any order and interleaved.
- A masked 32-way magnitude maximum per beat sets each half's scale, so
  zeros, subnormals, infinities, NaNs and masked tokens never set it.
- 32 conversion lanes with rounding to nearest even, FP8 subnormals,
  saturation of E4M3 infinities and the format's NaN, two words packed to one
  write beat, the per-channel key summary and a five-beat trailer.
- Nine write bursts a page on one ID, with completions between them, page and
  job retirement in order, and the number of leading pages written reported
  on every error. Every job, failed or not, closes with an end marker that
  travels in ring order beside the half-slots without taking one, so
  completions stay in job order.
- Descriptor validation, read errors on pages and on either block table,
  address faults, write errors and the engine's fatal halt, all with status
  codes and error capture.
- A clock gate per unit; no flop outside the front end is clocked while idle,
  and every macro's chip enable is low except on a cycle that reads or writes
  it.

The specification is `doc/kvq/interface.rst`, the unit structure
`doc/kvq/microarchitecture.rst` with the unit notes beside it, the model and
its NumPy check `doc/kvq/models.rst`, and the test plan
`doc/kvq/test_plan.rst`. The quantizer's review findings are in
`doc/design_review.rst` and its proofs in `doc/formal.rst`.

## Shrike-TOPP sampler

The sampler reads one row of up to 262,144 FP32 logits a job and returns one
token drawn by top-p (nucleus) sampling at the job's temperature, or the
argmax for a greedy job. It has its own top (`shr_topp`) with the same kinds
of port as the other blocks: one AXI4 manager (512-bit data, 40-bit
addresses, 7-bit IDs), one APB4 subordinate and one level interrupt, on one
clock. A row does not fit on chip, so the block reads it once per pass, up to
four times, at one 16-logit beat a cycle. This is release 0.9 of the sampler
(see the known issues).

```
             APB                 AXI4 manager
              |          AR            R                    AW, W, B
       +------+-----+  +--------+  +-------------+              |
irq <--| front end  |->| reader |->|   buffer    |              |
       | regs, jobs,|  | passes,|  | landing FIFO|              |
       | records    |<-| bursts |<-| side queue, |              |
       +-----+------+  +----^---+  | holds, drops|              |
             |   ^          | cuts +------+------+              |
             |   |          | skips       | beats               |
             |   |     +----+-----+ +-----v------+              |
             |   |     | selector |<|   lanes    |              |
             |   |     | r, token | | max, keys, |              |
             |   |     +----^-----+ | weights    |              |
             |   |          |       +-----+------+              |
             |   |          | Z, k* +-----v------+              |
             |   +- results +-------| histogram  |              |
             +-- records ---------> | bins, scans|  ------------+
                                    +------------+
```

### Features

- Top-p and greedy jobs from a descriptor ring, four jobs in flight, records
  on a completion ring, the common register layout and interrupt causes
  (register header in `sw/shr_topp_regs.h`), with the front end built from
  the cells in `rtl/common`.
- Four passes for a top-p job: the maximum and argmax, a coarse histogram of
  128 bins with Z and the target, a fine histogram of the threshold bin for
  k*, S and the nucleus count, and the sample. Pass 3 is skipped when the
  threshold bin holds one token, and its reads are used as pass 4. Pass 4
  stops at the sampled token.
- Exact integer arithmetic after the key: keys from the engine's FP32 adder
  and multiplier, weights from a generated 512-entry table, sums of up to 50
  bits, and one shared multiplier for the target and the draw.
- One read stream on one ID: 8-beat bursts that end at 512-byte boundaries,
  up to 64 reads outstanding, a 512-beat landing FIFO on one-port macros with
  room reserved at issue, so `rready` never waits, holds at pass boundaries
  and drops of cut jobs without waiting for their hold.
- 16 lane histograms on 1R1W register files with a valid bit per bin in
  flops, same-bin forwarding and a scan that stops at the target.
- Validation of every descriptor field, read errors in any pass, non-finite
  and all-masked rows, and changed logits, each with its status and the pass
  in which it ended; the engine's fatal halt for descriptor read and record
  write errors.
- A clock gate per unit, with every macro enable low while idle.

The specification is `doc/topp/interface.rst`, the unit structure
`doc/topp/microarchitecture.rst` with the unit notes beside it, the model and
its NumPy check `doc/topp/models.rst`, and the test plan
`doc/topp/test_plan.rst`. The sampler's review findings are in
`doc/design_review.rst`.

## Running

```
make lint test elab      # lint and formatting, every unit and top-level test of the three blocks, the design-read check
make mutants             # the deliberate test bugs of the three blocks against their tests
make formal              # the proofs at small sizes
make coverage            # line, branch and cover-point coverage of the three blocks' suites
```

CI (`.ci/run`) installs lcov and the Python packages in `dv/requirements.txt`,
then runs these four commands. The test suites are described in
`dv/README.rst`, `doc/kvq/test_plan.rst` and `doc/topp/test_plan.rst`.

Outside CI:

```
make model               # the Murphi models of the read stream and the append hazard
make synth               # the engine through synthesis at the slow corner
make synth-kvq           # the quantizer likewise
make pnr                 # each engine unit through layout at both corners
make pnr-kvq             # each quantizer unit likewise
make eqcheck             # each engine unit's synthesized netlist against its RTL
make eqcheck-routed      # each engine unit's routed netlist against its RTL
make eqcheck-top         # the engine's top level with its units as black boxes
make eqcheck-kvq eqcheck-routed-kvq eqcheck-top-kvq   # the same for the quantizer
make gls-smoke gls-reset # the synthesized netlist in simulation, and leaving reset from X
make gls-kvq-smoke gls-kvq-reset                      # the same for the quantizer
make power               # report_power of the standard job's windows
make power-kvq           # the same for the standard quantize job
make synth-topp pnr-topp eqcheck-topp eqcheck-routed-topp eqcheck-top-topp   # the same steps for the sampler
make gls-topp-smoke gls-topp-reset power-topp
```

The tools, their versions and which one runs each step are listed in
`tools/README.rst`; constraints and results of synthesis, layout,
equivalence and power are in `syn/README.rst`.

## Results

### Engine standard job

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

### Quantizer standard job

2,048 pages, E4M3, nine valid tokens in the last page, 300-cycle memory, no
backpressure, measured by the testbench's monitors (`make kvq-standard`).

| Figure | Target | Measured |
|---|---|---|
| Doorbell to completion record | at most 290,000 cycles | 264,736 cycles |
| Cycles with a valid read beat, first page beat to last | at least 90% | 99.54% |
| Bytes read over pages, block tables and descriptor | within 1% | 16,793,664, equal |
| Bytes written | the frames' K, V and trailer beats and the record | 9,043,968 and 64, equal |
| Codes, scales, trailers and records | equal to the model | equal |
| Lane operand loads over valid words (`make kvq-power`) | at most 2% more | 0.000% more |
| Unit clock edges while idle (every test) | none | 0 |

### Quantizer one-page jobs

64 one-page jobs posted together, the format changing between them,
300-cycle memory, no backpressure (`make kvq-back-to-back`).

| Figure | Target | Measured |
|---|---|---|
| Doorbell to the last completion record, a page | at most 200 cycles | 154.6 cycles (9,894 in all) |
| Jobs in flight (`STATUS.IN_FLIGHT`) | up to 8 | 8 |
| Frames and records | equal to the model | equal |

The unit clocks start on the second edge after a posting write and stop by
the second edge after the last R beat or B response, against a bound of three
(`make kvq-power`). After a halt they stop by the third edge
(`make kvq-desc-error-window`, `make kvq-fatal-descriptor`).

### Sampler jobs

The standard sample job (V = 262,144, T = 1.0, p = 0.9, u = 2^32 − 1, all
four passes), the standard batch (64 rows of 32,768 posted together) and a
greedy job of 262,144, each against the 300-cycle memory with no
backpressure (`make topp-standard`, `make topp-batch`, `make topp-greedy`).

| Figure | Target | Measured |
|---|---|---|
| Standard job, doorbell to completion record | at most 70,000 cycles | 66,326 cycles |
| Cycles with a valid read beat, first logits beat to last | at least 95% | 100.00% of 65,536 |
| Bytes read over the passes run and the descriptor | within 1% | 4,194,368, equal |
| Standard batch, doorbell to the last record | at most 9,000 cycles a job | 8,400.4 cycles a job |
| Greedy job of 262,144 | at most 17,500 cycles | 17,044 cycles |
| Bytes written | the records | 64 a job, equal |
| Records (token, argmax, m, nucleus, pass, status) | equal to the model | equal on every job of every test |
| Lane operand loads over beats that use them (`make topp-power`) | at most 2% more | 0.000% more |
| Unit clock edges while idle (every test) | none | 0 |

The pass holds of the standard job leave no gap in the R beats, because the
landing FIFO keeps 512 beats of room. The unit clocks start on the second
edge after a posting write and stop by the second edge after the last R beat
or B response, against a bound of three.

### Verification

| Check | Make target | Result |
|---|---|---|
| Unit and top-level tests of the three blocks, directed and constrained random | `make test` | all pass but the engine's `top-fatal-sleep`, on the known-issue list |
| Engine's deliberate test bugs | `make mutants-attn` | 30 of 30 killed |
| Quantizer's deliberate test bugs | `make mutants-kvq` | 27 of 30 killed, M26 proved equivalent by eqy, M13 and M29 waived as equivalent |
| Sampler's deliberate test bugs | `make mutants-topp` | 28 of 30 killed, M28 and M30 proved equivalent by eqy, none waived |
| Proofs | `make formal` | 23 of 23 (10 engine, 8 quantizer, 5 sampler), 85 s and 62 s |
| Lines and branches, engine units | `make coverage` | 99.6% of lines (2,553 of 2,564), 99.1% of branches (3,918 of 3,952) |
| Lines and branches, quantizer units | `make coverage` | 100.0% of lines (1,156), 99.9% of branches (1,173 of 1,174) |
| Lines and branches, sampler units | `make coverage` | 99.8% of lines (1,748 of 1,752), 99.8% of branches (1,880 of 1,883) |
| Cover-point bins at their goals | `make coverage`, `make test` | engine 126 of 126, quantizer 127 of 127, sampler 85 of 85 |

Every engine unit is at 95% or more of its lines and branches; the lowest is the
multiply array's branches at 96.5%. Every quantizer unit is at 100% of its
lines and all but one at 100% of its branches (see the known issues). Three
default arms that cannot run are excluded, one in the engine's top-k selector
and two in the common cells that both blocks use, each with its reason in
`dv/coverage/exclusions.txt`. The proofs are
described in `doc/formal.rst`. The engine's reorder buffer and heap checks,
the quantizer's block-table queue check and the sampler's buffer check are
bounded (see the known issues); the other proofs are unbounded. Every
sampler unit is at 98% or more of its lines and branches, with no exclusion
of its own; the lowest is the stream reader's lines at 98.0%, where
Verilator counts three arms of a function that do run as not covered (see
the known issues). CI (`.ci/run`) ran all four commands for the three blocks
in 55 minutes on a shared 8-core machine, beside `make power`, against an aim
of half an hour.

### Implementation

Synthesis (`make synth`, `make synth-kvq`) builds each block at the slow
corner, and the target fails on a negative slack in the path report at
2,500 ps with 50 ps of clock uncertainty.

| Figure | Engine (`make synth`) | Quantizer (`make synth-kvq`) |
|---|---|---|
| Cells | 978,025 | 138,617 |
| Registers | 192,096 | 36,276 |
| Area | 148,589 um² | 44,984 um² |
| Macros | 4 × fakeram7_256x256, 2 × fakeram7_128x64 | 16 × fakeram7_64x256 |
| Worst slack of the path report | +68.1 ps, an FP32 adder's alignment stage in the multiply array | +294.6 ps, the page reader's source frame address |

Layout (`make pnr`) runs the engine's units one at a time, each at full size,
at the slow (WC) and fast (BC) corners at 2,500 ps, from the unit netlists of
`make synth-units`. Slacks are in picoseconds after routing and extraction;
every net is routed, the router reports no DRC violation, every port has a
minimum and a maximum delay, and every APB, AXI and interrupt port keeps the
top's budget of 1,000 ps from the clock port. Every unit's synthesized netlist
(`make eqcheck`) and routed netlist (`make eqcheck-routed`) is proved equal to
its RTL.

| Unit | Cells | Setup WC | Hold WC | Setup BC | Hold BC | Routed proof |
|---|---|---|---|---|---|---|
| Front end | 17,873 | +452.6 | +42.4 | +580.5 | +17.9 | proved |
| Page walker | 64,821 | +594.4 | +51.4 | +845.4 | +18.7 | proved |
| AXI engine | 79,316 | +419.9 | +46.2 | +842.0 | +11.1 | proved |
| Multiply array | 521,115 | +605.0 | +24.0 | +803.8 | +5.5 | proved |
| Top-k selector | 34,843 | +512.5 | +45.9 | +879.3 | +18.0 | proved |
| Softmax unit | 75,349 | +509.6 | +59.1 | +840.7 | +18.1 | proved |
| Output unit | 309,590 | +668.1 | +7.6 | +829.4 | +7.0 | proved |

The engine's top level (reset synchronizer, six clock gates and the wiring
between units) is proved against its RTL with the units as black boxes
(`make eqcheck-top`). The synthesized netlist of the whole engine runs the
smoke job in simulation with the same result as the RTL (`make gls-smoke`),
and started from unknown state it leaves reset with every control output known
(`make gls-reset`).

The quantizer (`make pnr-kvq`) is laid out the same way, unit by unit at full
size, from the same config and SDC and the unit netlists of
`make synth-kvq-units`. Every net is routed, the router reports no DRC
violation, every port has a minimum and a maximum delay, and every chip port
keeps the top's budget.

| Unit | Cells | Area (um²) | Setup WC | Hold WC | Setup BC | Hold BC | Routed proof |
|---|---|---|---|---|---|---|---|
| Front end | 23,477 | 3,240 | +383.4 | +44.7 | +549.4 | +19.8 | proved |
| Page reader | 35,536 | 5,123 | +570.0 | +29.3 | +858.1 | +13.1 | proved |
| Page buffer (16 macros) | 31,424 | 28,740 | +352.3 | +36.3 | +739.8 | +19.8 | proved |
| Quantizer | 56,542 | 7,811 | +549.3 | +45.0 | +755.0 | +18.7 | proved |
| Writer | 30,378 | 4,196 | +644.8 | +55.9 | +865.0 | +19.5 | proved |

Every synthesized unit netlist of the quantizer is proved equal to its RTL
(`make eqcheck-kvq`), the routed ones too (`make eqcheck-routed-kvq`), and the
top level with its five units as black boxes (`make eqcheck-top-kvq`). The
netlist of `make synth-kvq` runs the smoke test with the same result and
cover-point lines as the RTL (`make gls-kvq-smoke`), and from unknown state it
leaves reset with every control output known (`make gls-kvq-reset`).

The sampler (`make synth-topp`) synthesizes to 187,114 cells, 30,598
registers and 40,471 um² with 4 × fakeram7_256x256 (the landing FIFO) and
16 × fakeregfile_128x64 (the histogram), and the worst slack of its path
report is +275.0 ps, in the selector's shared multiplier. It is laid out the
same way (`make pnr-topp`), unit by unit at full size from the same config
and SDC and the unit netlists of `make synth-topp-units`.

| Unit | Cells | Area (um²) | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Routed proof |
|---|---|---|---|---|---|---|---|---|
| Front end | 16,467 | 2,246 | 0 | +484.1 | +42.9 | +590.0 | +18.9 | proved |
| Stream reader | 2,049 | 270 | 0 | +759.3 | +42.5 | +880.9 | +19.3 | proved |
| Stream buffer (4 macros) | 31,228 | 15,157 | 0 | +509.4 | +59.2 | +819.6 | +18.7 | proved |
| Lanes | 97,259 | 11,547 | 0 | +706.5 | +30.1 | +871.9 | +13.4 | proved |
| Histogram (16 register files) | 48,126 | 11,224 | 2 | +520.4 | +44.4 | +839.9 | +16.3 | proved |
| Selector | 18,255 | 2,433 | 0 | +358.8 | +43.6 | +869.5 | +18.7 | proved |

Every net is routed, every port has a minimum and a maximum delay, and every
chip port keeps the top's budget. The histogram fails the layout gate on its 2 router DRC violations (see the
known issues). Every synthesized unit netlist is proved equal to its RTL
(`make eqcheck-topp`), the routed ones too (`make eqcheck-routed-topp`), and
the top level with its six units as black boxes (`make eqcheck-top-topp`).
The netlist of `make synth-topp` runs the smoke test with the same result and
cover-point lines as the RTL (`make gls-topp-smoke`), and from unknown state
it leaves reset with every control output known (`make gls-topp-reset`).

### Power

`make power` runs OpenSTA's `report_power` at the slow corner on each unit's
module of the `make synth` netlist, with every register and port annotated
from three windows of the engine's standard job in RTL simulation (1,000
cycles in pass 1, 1,000 in pass 2, and 32 idle cycles after the completion
interrupt, with every unit clock stopped). The job average weights the windows
by the job's measured cycles: 66,268 in pass 1, 34,199 in pass 2, and the
other 1,863 at idle power. The figures leave out the clock tree, all wires,
the top level's 185 cells (the six unit clock gates among them) and glitches.
`make -j6 power` takes about 90 minutes, most of it in the multiply array's
reports.
Figures in mW:

| Unit | Pass 1 | Pass 2 | Idle | Job average |
|---|---|---|---|---|
| Multiply array | 86.87 | 86.32 | 0.870 | 85.12 |
| Output unit | 18.95 | 34.63 | 0.522 | 23.86 |
| AXI engine | 11.44 | 11.40 | 0.618 | 11.23 |
| Softmax unit | 5.78 | 7.37 | 0.129 | 6.21 |
| Top-k selector | 5.26 | 5.28 | 0.320 | 5.17 |
| Page walker | 5.17 | 5.10 | 0.108 | 5.05 |
| Front end | 1.41 | 1.41 | 1.406 | 1.41 |
| Engine, sum of units | 134.87 | 151.52 | 3.97 | 138.05 |

These engine figures are of the `make synth` netlist of the RTL of commit
e768540 (978,025 cells).

`make power-kvq` does the same for the quantizer on the `make synth-kvq`
netlist of the RTL of commit 7dee6d6 (136,335 cells), from two windows of the standard quantize job (1,000 cycles in the
page stream, and 32 idle cycles after the job with every unit clock stopped).
The job average weights the stream window by the 263,603 cycles from the first
page beat to the last and the other 1,133 at idle power. The figures leave out
the same as the engine's, the top level's cells (the four unit clock gates
among them) and real SRAM power, since the macros' Liberty files are
placeholders. Figures in mW:

| Unit | Stream | Idle | Job average |
|---|---|---|---|
| Page buffer (16 macros) | 22.05 | 2.091 | 21.97 |
| Quantizer | 7.19 | 0.091 | 7.16 |
| Writer | 3.59 | 0.042 | 3.57 |
| Page reader | 3.36 | 0.061 | 3.35 |
| Front end | 2.04 | 2.038 | 2.04 |
| Quantizer, sum of units | 38.23 | 4.323 | 38.09 |

`make power-topp` does the same for the sampler on the `make synth-topp`
netlist of the RTL of commit 1f02121 (187,233 cells), from one window of 1,000 cycles in each of the standard sample job's
four passes and an idle window after the job with every unit clock stopped.
The job average weights each pass window by its 16,384 cycles and the other
790 of the job's 66,326 at idle power. The figures leave out the same as the
quantizer's. The histogram's register files take 36.5 mW of its figure in
every pass, because their placeholder library charges the clock pins on every
edge whatever the enables. Figures in mW:

| Unit | Pass 1 | Pass 2 | Pass 3 | Pass 4 | Idle | Job average |
|---|---|---|---|---|---|---|
| Histogram (16 register files) | 40.01 | 42.99 | 40.05 | 40.10 | 2.136 | 40.33 |
| Lanes | 4.01 | 36.85 | 36.93 | 36.84 | 0.170 | 28.32 |
| Stream buffer (4 macros) | 7.57 | 7.56 | 7.56 | 7.57 | 0.554 | 7.48 |
| Selector | 1.11 | 2.17 | 2.18 | 2.72 | 0.032 | 2.02 |
| Front end | 1.32 | 1.32 | 1.32 | 1.32 | 1.324 | 1.32 |
| Stream reader | 0.17 | 0.17 | 0.17 | 0.17 | 0.003 | 0.17 |
| Sampler, sum of units | 54.18 | 91.06 | 88.20 | 88.72 | 4.219 | 79.63 |

The quantizer's and the sampler's figures are of netlists from before commit
bcfbcde, which adds 44 registers to each front end for its APB write target
and data.

`syn/README.rst` has the method and what each figure annotates.

## Known issues

All blocks:

- CI runs past its aim of half an hour: 55 minutes for the four commands on
  a shared 8-core machine, with `make power` running beside it.

Engine:

- The timing margin is modest. `make synth` passes with +68.1 ps in an FP32
  adder's alignment stage of the multiply array, and the whole design's
  layout estimate is +1.1 ps. Synthesis builds the paths between registers
  for 85% of the period to reach this, while the constraints keep 2,500 ps;
  with the tool's default settings the path report of an earlier build was
  −306 ps. Hold slack after layout is thin in the multiply array and the
  output unit, +5.5 ps and +7.0 ps at BC (`make pnr`).
- The random mixes seldom give a failed attend's tag to a new attend while
  the selector is still sending the failed job's selection. That order is
  covered by `top-selection-after-failure` and `top-selection-tag-reuse`.
  Both tests predict a pass-2 block-table read that fails where pass 1 read
  the same beat without error by overriding the failed job's status, because
  the model's read errors depend on the address alone.
- The selector holds k to 1 to 256 for a failed job whose tag has already
  passed to an append or an invalid descriptor (a k field of 0 or above 256).
  Only the unit test (`make test-topk`) reaches that case; no top-level test
  does.
- The walker's bound of 12 open selection streams comes from reasoning over
  the tags and the queues that can hold an end marker. Its checker asserts
  it, and no test comes near it.
- The units have not been assembled into one layout, so the paths between
  units are covered only by the port budgets of the constraints. No DRC or
  LVS deck has been run on the GDS beyond the router's own checks.
- The top-level equivalence proofs (`make eqcheck-top`,
  `make eqcheck-top-kvq`) run with the checker's guard against pulses on
  clocks and resets turned off, because with it on the checker refuses the
  netlist, a gated clock reaching a boxed unit's clock pin. The gated unit
  clocks and the synchronized reset are therefore proved only at clock edges,
  not free of pulses between them, which is argued from the clock-gate latch
  and the synchronizer's structure (`syn/README.rst`, Equivalence). The top
  of the `make synth` netlist itself is not proved, because synthesis
  reshapes the ports of the kept units.
- The gate-level runs are functional only (no cell delays) and cover the
  smoke job and the reset bench. The bound checkers are left out of netlist
  runs, because their targets' internal signals are gone.
- The power figure leaves out the clock tree, the wires and the top level's
  clock gates, and the idle cycles around the passes are weighted at idle
  power, so the job average is a lower bound.
- Two proofs are bounded. The reorder buffer is proved for 16 cycles at 2
  slots (an unbounded run at 4 slots gave no answer in 9 minutes). The heap
  is checked at 8 entries, every level included, for 8 cycles (one operation)
  from any state in which it can stand idle, which covers runs whose
  operations enter at least 7 cycles apart; the deeper checks at two
  operations and at 16 entries run outside `make formal`
  (`make formal-topk-deep`). That the assumed idle states include every
  reachable one is argued in `doc/formal.rst`, not proved.
- The multiply array has 31% more registers and the output unit 16% more than
  before the timing work, from the lane multiplier's extra stages and the
  adders' round stage, which costs power.
- Under Verilator a `dist` bucket is drawn before the other constraints are
  solved, so many random draws fail there and are drawn again, and the random
  tests draw other values for the same seed than in the simulator.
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
- After a descriptor read error with no job in flight, the unit clocks stop
  7 edges after the failing R beat, against the specification's bound of 3
  (Power). The beat passes the reorder buffer's input register, skid queue,
  SRAM bank and output queue before the front end sees it, so the AXI engine
  is busy for five of those edges. `top-fatal-sleep` runs this halt under
  the bound of 3 and is on the known-issue list (`make known-issues`).
  `top-fatal` runs in `make test` and allows 7 edges for this halt alone, so
  a later stop still fails it. Two attempts to shorten the path reached
  5 edges and broke checker rules of the reorder buffer, and meeting 3 would
  need a bypass for error beats in the read return path. After a completion
  write error and after every other halt the clocks stop by the third edge.
- The interface specification's edge bounds for register updates, `BUSY`,
  the descriptor reads still presented after a fatal error or an `ENABLE`
  clear, and `rready`'s one-cycle dips were derived from the RTL and checked
  by simulations outside the suite. The tests do not check them to the
  cycle.

Quantizer:

- The units are laid out one at a time, as for the engine, and not assembled
  into one layout, so the paths between units are covered only by the port
  budgets of the constraints. No DRC or LVS deck has been run beyond the
  router's own checks.
- The gate-level runs are functional only (no cell delays) and cover the
  smoke test and the reset bench, on the netlist of `make synth-kvq`.
- The power figure leaves out the clock tree, the wires, the top level's
  cells (the four unit clock gates among them), glitches and real SRAM power
  (the macros' figures come from the platform's placeholder library), and
  counts the cycles outside the page stream at idle power, so the job average
  is a lower bound.
- The ring proofs run one unit at a time, each assuming at its ports what the
  others show; the three units are not proved together. No proof shows
  progress, only that nothing happens early, twice or out of order. The
  buffer proof leaves out the data path, and the
  writer proofs run at 4 track and 4 end-queue entries instead of 32 and 8.
- The block-table queue proof is bounded at 13 cycles, in which no fourth
  pair is outstanding, so the four-pair limit and the entry kept for the head
  job are checked by assertions in simulation only.
- One branch of the quantizer's front end (a dispatched job waiting while the
  reader's job queue is full) is never taken. It is unreachable by reasoning,
  because the reader's queue has as many places as there are tags and a job
  leaves it before its tag frees, but this is not proved.
- The testbench's check that no ninth job holds a tag counts a job as holding
  it only while the job has reads, bursts or records still to come.
- `kvq-desc-error-window` fails a descriptor read only when it is accepted
  more than eight edges after the failing descriptor beat, one edge later than
  the specification's bound of the seventh edge (Fatal errors). The test keeps
  `arready` high, so a read presented on the eighth edge still passes, and the
  suite does not check the bound to the edge.
- The pair store full is an SVA cover property in the reader's bound
  checker. The coverage data of `make coverage` record it as hit (in six
  tests, `kvq-long-then-short` among them), but it is not one of the cover
  points checked against a goal; reads outstanding on IDs 64 and 65 at their
  limits are, from the AXI port.
- Two deliberate test bugs, M13 and M29, survive because they are equivalent
  in the block, and are waived with their reasons rather than proved.
- The interface specification's edge bounds for register updates, `BUSY`,
  the reads and writes still presented after an error, a fatal halt or an
  `ENABLE` clear, and the block-table pairs of a failed job were derived from
  the RTL and checked by simulations outside the suite. The tests do not
  check them to the cycle, and the pairs of a failed job not at all.

Sampler:

- This is release 0.9 of the sampler (`VERSION` reads 0x0000_0009), because
  one unit's layout does not pass its gate. The histogram's layout
  (`make pnr-topp-hist`) leaves 2 router DRC violations (end-of-line
  keep-outs on M5 beside the pin edge of its first register-file column),
  with every net routed and positive setup and hold at both corners. Its 16
  register files are placed in columns by `syn/pnr/topp_hist_macros.tcl`,
  which routed clean on the histogram before its read data gained a
  register. On the larger netlist the same columns left about 885
  violations at the config's 50% core, 883 at 40%, 3,627 with the pin edges
  moved half an M5 track, 14 at 54%, and 2 at 54% once the two files of each
  pair abut exactly, which is the layout the config and script now give.
  The other five units pass every layout check.
- The units are laid out one at a time, as for the other blocks, and not
  assembled into one layout. No DRC or LVS deck has been run beyond the
  router's own checks. The gate-level runs are functional only.
- The power figures leave out the clock tree, the wires, the top level's
  cells and glitches. The histogram's register files come from the
  platform's placeholder Liberty, which charges their clock pins on every
  edge whatever their enables, so the figure cannot show the enable gating
  that the power monitor checks in simulation.
- The proofs run one unit at a time and show no progress. The buffer proof
  is bounded at 14 cycles, because its FIFO and side queue take their sizes
  from the package, and one histogram lane is proved, not the scan or the
  sums across lanes.
- The scan reads up to seven bins of every register file past the bin that
  reaches the target, because its stop is known only at the end of its
  pipeline. These reads are counted as scan work.
- The lanes hold 16 copies of the 512-entry weight table as logic, about
  half of the lanes' cells.
- Two rules of the Power section are checked by the power monitor but never
  reached by a test: clearing `ENABLE` while descriptors are held, and
  posting with `ENABLE` clear. A write of `ERR_INFO` in the cycle of a new
  capture cannot be told apart at the ports from one a cycle later, and the
  specification gives no latency from a `DESC_TAIL` write to the descriptor
  read, so neither is checked to the cycle.
- The engine's AXI protocol checker is tied to the engine's AXI unit, so the
  sampler's port rules are checked by its testbench's monitor instead.
- Verilator folds the returns of two small functions (the reader's next
  pass and the lanes' order word) into one expression and drops four
  branch counters, so those points read as not covered although they run.
- A coarse scan cannot stop at its last bin at the top level, because keys
  from 15,873 up weigh 0, so that case is covered by the histogram's unit
  testbench only.
- The interface specification's edge bounds for register updates, `BUSY`
  and the descriptor reads still presented after a fatal error or an
  `ENABLE` clear were derived from the RTL and checked by simulations outside
  the suite. The tests do not check them to the cycle.
