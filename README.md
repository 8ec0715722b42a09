# Innisfail-PTR

Innisfail-PTR is an inline pre-trade risk gate for one 25 Gb/s order-entry
port. It sits between the client-side and exchange-side session engines of a
trading NIC, checks every client order against price, size, credit,
position, rate and kill limits in a fixed 24 cycles, and forwards it to the
exchange or rejects it to the client. Exchange feedback keeps its view of
open orders, exposure and positions exact. It is written in Verilog-2005 with
bound SystemVerilog checkers, runs on one 390.625 MHz clock, and targets
ASAP7 with its SRAM macros.

```
 s_ord --> ptr_ingress --fields--> ptr_chk --outcome--> ptr_egress --> m_exch
              |  ^ admission        |  ^  |                ^  ^    +--> m_client
              |  +------------------+--+--+----------------+  | generated cancels
              +--payload beats------+--+--+-------------------+
                        lookups     v  |  v order op           |
                               ptr_ref  +- ptr_exp <--+         |
                                  ^     +- ptr_ord ---+---------+
 s_fb  --> ptr_fb --session lookup+            ^       |
              +--match-------------------------+       |
              +--increase, release---------------------+
 APB  <--> ptr_ctl --kill, reject-new, table commands, timebase--> all units
```

## Features

- Two AXI4-Stream inputs (client orders, exchange feedback) and two outputs
  (to the exchange, to clients), 64 bits wide, and an APB4 host port.
- First beat in to first beat out in exactly 24 cycles whenever the output
  is ready, with admission by output window on both output streams.
- One 64-byte message every 8 cycles on both inputs at once.
- Framing, length, type, version, `tkeep` and sequence checks with one reject
  per malformed frame; a frame with a `tvalid` gap is replayed as a new slot.
- Session, instrument and account limit tables in two banks, with hitless
  swap and a copy of the new active bank back into the shadow bank.
- Price collar, maximum quantity and notional (three-stage 32x32
  multiplier), restricted list, per-session token bucket, and session,
  account and global kill.
- Open and executed notional per account and side, and a two-bank hashed
  position table, in read-modify-write pipelines that forward every update
  exactly once and carry poison with every value.
- A four-bank hashed open-order table with duplicate detection, one pending
  request per order, closed orders, and exact release arithmetic for acks,
  fills, cancel-acks (the exchange's own and answers to the gate's) and
  rejects.
- Outbound sequence numbers stamped per session and stream.
- SECDED on every table word, scrubbers, an age queue for unanswered
  requests, fail-closed reject-new with a 16-entry error log, snapshot and
  restore with a delta tracker, and a recovery command.
- Mass cancel by session, account or global scope.
- A C register header, [sw/ptr_regs.h](sw/ptr_regs.h).

The specification is [doc/interface.rst](doc/interface.rst). The units and
their timing are in [doc/microarchitecture.rst](doc/microarchitecture.rst),
the tests in [doc/verification_plan.rst](doc/verification_plan.rst) and the
design review in [doc/design_review.rst](doc/design_review.rst).

## Building and testing

The checks need Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11
and the packages in `dv/requirements.txt`. The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the default and the
smallest build), `make test` (every unit and top-level cocotb test with the
bound assertions on, in parallel), `make elab` (Yosys finds no latch,
combinational loop, undriven or multiply driven net) and `make mutants` (the
RTL mutants enabled in `dv/mutants.tsv`, each applied to a copy of `rtl/` and
run against its test).

Other targets run outside CI:

| Target | What it does |
|---|---|
| `make scrub` | Measures the scrub period of every table at the default sizes |
| `make formal` | SymbiYosys proofs at small sizes of `ptr_chk`, `ptr_ingress`, `ptr_egress`, the exposure pipeline and the free-slot list (exactly one outcome per slot, admission rules, nothing lost or duplicated, forwarding exactly once); egress order and timing and the free list are bounded (48, 72 and 40 cycles) |
| `make model` | Model-checks the Murphi models in `formal/murphi` (Debian package `rumur`) |
| `make synth` | Synthesizes the full-size design with the OpenROAD flow and times it at the slow corner |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, first beat in to first beat out, egress ready | 24 cycles, no variation | 24 cycles on every outcome whose stream was ready (min 24, max 24 in `line_rate_random` and `mass_cancel_load`) | `make test` |
| Throughput | One 64-byte message per 8 cycles on both inputs at once | Admission gap 8 cycles at line rate; `feedback_full_rate` runs both inputs at full rate with exact exposure | `make test` |
| Reject-new after detection or expiry | Within 16 cycles | 7 cycles after an uncorrectable error is first read; 7 cycles after an age timeout | `make test` |
| Order table full at `NUM_ORDERS` open orders | No reject at the rated load | 0 table-full rejects at 4,096 open orders, random and sequential keys, with churn | `make test` |
| Scrub period, with `m_client` held low and feedback at full rate | Every entry within 2^20 cycles at full load | 505,860 cycles for the slowest table (free-slot list); 81,939 for the instrument table | `make scrub` |
| Cells after synthesis, default sizes | — | 363,561 standard cells and 370 `fakeram7_2048x39` macros | `make synth` |
| Worst setup slack at the slow corner, 2.56 ns | ≥ 0 | +344 ps after pre-placement fan-out buffering (−3,187 ps with the unbuffered synthesis netlist); no placement or wires | `make synth` |

## Known issues

- `CNT_ECC_SINGLE` counts one event when one op corrects the same index of
  several key or position banks (`ecc_count_per_word[min]` fails, and so does
  the count check at the end of `scrub_period[max]`, whose times all meet
  the target).
- An uncorrectable error in a per-session sequence table puts the global
  scope into reject-new, because those tables do not know the account.
- Mutants: see `dv/mutants.tsv`. Seven survivors (1, 3, 7, 8, 12, 20, 29)
  are proved equivalent by eqy (`scripts/eqy.sh`, outside CI; 1 and 7 only
  under the host-request and phase rules of `ptr_top`). Three (21, 27, 28)
  survived and have neither a new test nor a proof yet; 27 changes the data
  of a refused feedback-sequence read, which the specification leaves open.
- The layout flow (`make pnr`), the coverage target and the gate-level
  simulation of the synthesized netlist are not built yet, and `make formal`
  is not yet part of CI. The formal properties' simulation binds
  (`dv/sva/bind_formal.sv`) are not yet listed in `dv/sva/sva.f`, so
  simulation does not check them. Timing so far is post-synthesis only,
  before placement.
- Tables of 1,024 entries use a whole `fakeram7_2048x39` macro each, half
  empty.
- A mass cancel stays busy for as long as the exchange leaves one of its
  cancels unanswered; the age fault is raised but the order is kept until
  the host invalidates it.
- Order-key ways with an uncorrectable error stay in use until reset, and an
  order whose key words are uncorrectable cannot be invalidated.
