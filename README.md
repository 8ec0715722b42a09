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
- First beat in to first beat out in exactly 24 cycles for every message
  whenever the output is ready, with admission by output window.
- One 64-byte message every 8 cycles on both inputs at once.
- Framing, length, type, version, `tkeep` and sequence checks, with one
  reject per malformed frame; frames with a `tvalid` gap are replayed.
- Session, instrument and account limit tables in two banks with hitless
  swap and a copy back to the shadow bank.
- Price collar, maximum quantity and notional (a three-stage 32x32
  multiplier), restricted list, per-session token bucket, and session,
  account and global kill.
- Per-account open and executed notional per side, and a hashed two-bank
  position table, with read-modify-write pipelines that forward every update
  exactly once.
- A four-bank hashed open-order table with duplicate detection, one pending
  request per order, closed orders, and exact release arithmetic for acks,
  fills, cancel-acks and rejects.
- Outbound sequence numbers stamped per session and stream.
- SECDED on every table word, scrubbers, poison carried through forwarding,
  an age queue for unanswered requests, fail-closed reject-new with an error
  log, snapshot and restore with a delta tracker, and a recovery command.
- Mass cancel by session, account or global scope.

The specification is in [doc/interface.rst](doc/interface.rst), the units
and their timing in [doc/microarchitecture.rst](doc/microarchitecture.rst),
the tests in [doc/verification_plan.rst](doc/verification_plan.rst) and the
design review in [doc/design_review.rst](doc/design_review.rst). Software
uses [sw/ptr_regs.h](sw/ptr_regs.h).

## Building and testing

The checks need Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11
and the packages in `dv/requirements.txt`. The test command is:

```
make ci
```

which runs `make lint` (Verilator `-Wall` and slang on the default and the
smallest build), `make test` (every unit and top-level cocotb test, with
assertions on) and `make elab` (Yosys finds no latch, combinational loop,
undriven or multiply driven net). Outside CI, `make model` model-checks the
Murphi models in `formal/murphi` (Debian package `rumur`), and `make synth`
synthesizes the full-size design with the OpenROAD flow and times it at the
slow corner.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, first beat in to first beat out, egress ready | 24 cycles, zero variation | to be measured | `make test` |

## Known issues

- To be completed.
