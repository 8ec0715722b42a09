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
- SECDED on every table word, with corrected words counted, scrubbers,
  an age queue for unanswered requests, fail-closed reject-new with a
  16-entry error log, snapshot and restore with a delta tracker, and a
  recovery command.
- An uncorrectable sequence entry read for a message puts only that
  message's account into reject-new. An uncorrectable session or account
  entry is logged once and stays poisoned until the host rewrites it.
- A clear-way host command that frees an order-key way whatever it holds,
  and an error log that names the uncorrectable ways of an order-key error.
- Mass cancel of any number of session, account and global scopes at once,
  each served by the same walker passes and reported done on its own. A
  cancel left unanswered holds its scope only until its age timeout.
- Sizes checked at elaboration: powers of two within the stated ranges.
- A C register header, [sw/ptr_regs.h](sw/ptr_regs.h).

The specification is the
[Innisfail-PTR interface specification](doc/interface.rst). The units and
their timing are in [Innisfail-PTR microarchitecture](doc/microarchitecture.rst),
the tests in the [Innisfail-PTR verification plan](doc/verification_plan.rst)
and the findings of the plan reviews in [Design review](doc/design_review.rst).

## Building and testing

The checks need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, ccache, Python 3.11 and the packages in `dv/requirements.txt`. The test
command is:

```
make ci
```

It runs `make lint` and `make elab`, then `make coverage`, `make mutants`
and `make formal` side by side:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, the smallest and an intermediate build (256 sessions, 4,096 instruments, 16,384 orders), and a check that unsupported sizes stop elaboration |
| `make elab` | Yosys reads the whole design and finds no latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Every unit and top-level cocotb test, with the bound assertions and formal properties on, on models built with line, branch and user coverage. It fails below 90% of the lines or branches of `rtl/`, on an exclusion in `dv/coverage_exclusions.tsv` that matches nothing, and on a cover property that was never hit |
| `make mutants` | Applies each enabled row of `dv/mutants.tsv` (deliberate test bugs) to a copy of `rtl/` and runs its test, which must fail |
| `make formal` | SymbiYosys proofs of `ptr_chk`, `ptr_ingress`, `ptr_egress`, the exposure pipeline, the free-slot list and the expected slot of the order pipeline at small sizes, and the eqy proofs of the equivalent mutants |

The three long targets share one make jobserver with a slot per core that
`nproc` reports (`JOBS` sets another number), and every test, mutant, proof
task and C++ compile waits for a slot. Each distinct simulator is built
once, in a folder named by a hash of its sources, parameters and options,
before its tests are spread over all pytest workers, each test in a folder
of its own. Mutants compile through ccache, so that each recompiles only the
C++ that its row changed, and stop at their first failing cocotb test.

Other targets run outside CI:

| Target | What it does |
|---|---|
| `make test` | The tests of `make coverage` without coverage |
| `make scrub` | Measures the scrub period of every table at the default sizes |
| `make model` | Model-checks the Murphi models in `formal/murphi` (Debian package `rumur`) |
| `make synth` | Synthesizes the full-size design with the OpenROAD flow, keeping the eight units as modules so that the report gives cells per unit, and times it at the slow corner before placement. It fails on a negative or untimed worst slack after pre-placement fan-out buffering and on a cell without a timing model |
| `make gls` | Synthesizes `ptr_top` at the minimum sizes, with the checks of `make synth`, and simulates the netlist in Icarus with the ASAP7 cell models: a reset check from X and the `smoke` test against the model |
| `make pnr` | Lays out each unit in `PNR_UNITS` alone at the minimum sizes with the OpenROAD flow, summarizes every run with `syn/pnr_report.py` and fails if a flow failed or a run is not clean (see Unit layouts) |
| `make grid` | Runs the flow for each unit in `GRID_UNITS` through the floorplan and power grid only, then counts the M4 to M5 via columns of VDD and VSS on every macro and runs `check_power_grid` on both nets, with the logic cells removed because they are not placed yet |
| `make cells` | Synthesizes each unit in `CELL_UNITS` alone at the minimum sizes with the flow's synthesis step, once flattened as `make pnr` lays it out and once with the unit's own submodules kept, prints the cells and macros of the unit and of each submodule, and times the flattened netlist at the WC corner after pre-placement buffering as `make synth` does |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, first beat in to first beat out, egress ready | 24 cycles, no variation | 24 cycles on every outcome whose stream was ready (min 24, max 24 in `line_rate_random` and `mass_cancel_load`) | `make test` |
| Throughput | One 64-byte message per 8 cycles on both inputs at once | Admission gap 8 cycles at line rate; `feedback_full_rate` runs both inputs at full rate with exact exposure | `make test` |
| Reject-new after detection or expiry | Within 16 cycles | 7 cycles after an uncorrectable error is first read; 7 cycles after an age timeout; 7 cycles after c0 for an inbound sequence entry error (read by polling every 2 cycles) | `make test` |
| Order table full at `NUM_ORDERS` open orders | No reject at the rated load | 0 table-full rejects at 4,096 open orders, random and sequential keys, with churn | `make test` |
| Scrub period, with `m_client` held low and feedback at full rate | Every entry within 2^20 cycles at full load | 505,860 cycles for the slowest table (free-slot list); 81,939 for the instrument table; `CNT_ECC_SINGLE` 21 for 21 planted errors; measured on revision 7f41e4f and not again since the position scrubber began to read one way per op, which makes its pass 262,144 cycles at the default sizes by the design's pace | `make scrub` |
| `CNT_ECC_SINGLE` after a corrected read | Within 32 cycles of the read | Each of 18 planted words, one in every table and bank, shown by the first read of the counter set up 3 to 10 cycles after its rewrite or busy clear (`ecc_count_latency`) | `make test` |
| Line coverage of `rtl/` | 90% | 98.4% (689 of 700 points, 6 excluded with reasons) on revision d5ae8a6 | `make coverage` |
| Branch coverage of `rtl/` | 90% | 98.6% (1,398 of 1,418) on revision d5ae8a6 | `make coverage` |
| Cover points of the verification plan | Every one hit | 55 of 55 on revision d5ae8a6, with 191 tests passing and none expected to fail | `make coverage` |
| Formal proofs | Pass | 16 SymbiYosys tasks pass: 4 unbounded by PDR, 3 by k-induction (exposure at depth 4, the host slot of the order pipeline at depth 2), egress order and timing bounded at 48 and 72 cycles, the free list at 40, 6 covers at 12 to 60 | `make formal` |
| Mutants | 30 rows, each killed or proved equivalent, at most two waived | 21 killed, 8 proved equivalent, 1 waived (row 21) | `make mutants`, `make formal` |
| Cells after synthesis of each unit alone, minimum sizes | — | `ptr_ord` 47,860 and 52 macros, `ptr_exp` 37,545 and 87, `ptr_ctl` 28,634 on revision 6505aa4, before the change of `ptr_ctl` on this revision (`make cells`); `ptr_fb` 26,215 and 2 and `ptr_ingress` 5,988 and 2 on revision 7f17991, `ptr_chk` 18,973 and 4 on revision a12cb6e, `ptr_egress` 15,520 and 6 on revision bd669e7, all with this revision's RTL of the unit (the synthesis step of `make pnr`); `ptr_ref` 36,919 and 46 on an earlier revision, before its count records | `make cells`, `make pnr` |
| Worst setup slack of a unit alone at the slow corner, minimum sizes, before placement | ≥ 0 | `ptr_exp` +188.5 ps, `ptr_ord` +179.2 ps, `ptr_ctl` +172.7 ps on revision 6505aa4 | `make cells` |
| Cells after synthesis of `ptr_top`, full size, units kept | — | 335,208 cells and 380 macros: `ptr_ord` 95,844, `ptr_ctl` 77,455, `ptr_ref` 52,986, `ptr_exp` 39,718, `ptr_fb` 27,259, `ptr_chk` 19,010, `ptr_egress` 16,821, `ptr_ingress` 6,115, on revision 17a3559 and again on dec82ee with the same RTL, before the change of `ptr_ord` in b981c12 | `make synth` |
| Worst setup slack of `ptr_top` at the slow corner, full size | ≥ 0 | +447.0 ps after pre-placement fan-out buffering, −3,250.8 ps before; no placement or wires; revisions 17a3559 and dec82ee, not run since the change of `ptr_ord` | `make synth` |
| Cells after synthesis of `ptr_top`, minimum sizes, units kept | — | 222,776 cells and 199 macros: `ptr_ord` 47,468, `ptr_ref` 42,065, `ptr_exp` 38,350, `ptr_ctl` 28,318, `ptr_fb` 26,211, `ptr_chk` 18,979, `ptr_egress` 15,381, `ptr_ingress` 6,004, on revision 17a3559 | `make gls` (its synthesis step) |
| Worst setup slack of `ptr_top` at the slow corner, minimum sizes | ≥ 0 | +537.5 ps after pre-placement fan-out buffering, +381.9 ps before; no placement or wires; revision 17a3559 | `make gls` (its synthesis step) |
| Gate-level reset, minimum sizes | Every control output known after reset | Known after reset from X, with the SRAMs at X and at random, on revision 17a3559 | `make gls` |
| Gate-level smoke test, minimum sizes | Passes against the model | Passes on the netlist of revision 17a3559 with every flop started at a random bit; started from X it fails by X pessimism (see Known issues) | `make gls` |
| Wall time of `bash .ci/run` from a fresh clone with an empty HOME | 30 minutes on eight cores | Passed in 8 min 26 s on eight cores, 48 minutes of CPU time, in a fresh clone but with a HOME whose Python already held the packages (revision d5ae8a6); 17 min 47 s, 91 minutes of CPU time, with an empty HOME (revision 6505aa4); on revision d1408f6 it passed in 36 min 45 s, 108 minutes of CPU time, on eight cores that it shared at a lower priority with a layout and a gate-level run, which is no measure of its own time; 22 min 32 s on six (`taskset -c 2-7`, revision 13eee1f) | `make ci` |
| The same under `taskset -c 0,1` | Within 90 minutes on two cores | Passed in 82 min 16 s, 126 minutes of CPU time (revision 5cad20d, with a layout running on the other six cores) | `make ci` |

### Unit layouts

The whole gate is far past 40,000 cells even at the minimum sizes, so
`make pnr` lays out each of the eight units alone at those sizes (64
sessions, 1,024 instruments, 4,096 orders), from one flow configuration
(`syn/config.mk`) and one set of constraints (`syn/constraint.sdc`). The
constraints give every unit port its own maximum and minimum delay from
what drives and receives it at the top level, counted from the clock at the
unit's own flops. `FLOW_HOME` must point at the OpenROAD flow scripts, and
each run is made in `build/pnr/<unit>`:

```
make pnr PNR_UNITS="ptr_chk ptr_fb"
```

Every unit in `PNR_UNITS` (all eight by default) is laid out, also after
another has failed, `PNR_JOBS` at a time (default 1) with `NUM_CORES`
threads each (default 4). Each layout starts from an empty run folder,
because the flow's make neither tracks `syn/config.mk` nor removes the log
of a final report that failed, so a kept folder could pass on the reports
of an older layout. `syn/pnr_report.py` then summarizes every run, and the
target fails if a flow failed or a run is not clean.

A run is clean when every net is routed and reaches every pin it
connects, the router reports no DRC violation, no setup or hold slack is negative at WC or BC, the flow's final
power-grid check passes on VDD and VSS, no port other than the clock lacks
a maximum or a minimum delay, no endpoint is unconstrained, and the one
clock has a period of 2,560 ps. The figures come from three files of the
run:

| File | Written by | Figures |
|---|---|---|
| `6_corners.rpt` | `syn/corners.tcl`, after the final extraction | Worst and total negative slack per corner, unrouted nets, pins that the extracted wire of a routed net does not reach, ports without a maximum or minimum delay, unconstrained endpoints (as `check_setup -unconstrained_endpoints` counts them), clock period |
| `5_2_route.json` | Detailed routing | Router DRC count |
| `6_report.log` | The flow's final report | `analyze_power_grid` on VDD and VSS |

Cells, area and macros are read from `6_report.json`. `syn/corners.tcl`
lists each port, endpoint and unreached pin it counts in `6_report.log`.
A slack that rounds to −0.0 ps counts as negative, and a corner that times
no path fails the run. Macro pins that
the RTL ties off (the write mask of the register file and the pad bits of a
RAM's write data) are driven by tie cells, so the timer holds them constant
and does not count them. A missing report fails the run, and a supply net
whose check is not found in the log, because the final report stopped
before it, counts as failed.

A few units have settings of their own in `syn/config.mk`:

| Unit | Setting | Reason |
|---|---|---|
| `ptr_ref` | Macros 10 µm apart with a 1 µm blockage | Packed, the 46 table macros left no rows between them, the clock tree's leaf buffers moved up to 128 µm away after the tree was balanced, and the macro clocks arrived up to 500 ps after the flops that write them |
| `ptr_exp` | Macros 5 µm apart with a 1 µm blockage | Packed, the 87 macros left no rows between them, and hold buffers found no site (DPL-0036). A 10 µm halo leaves the macro placer too little room (MPL-0065) |
| `ptr_exp` | Clock tree without dummy loads | Detailed placement found no site within reach for a dummy load (DPL-0036) |
| `ptr_exp` | Pins on the left edge only, core 35% used | With pins on every edge, the flops of the fault output were placed at far corners, where their clock came 430 ps after the flops near the tree's balance point, and the output missed its budget by 170 ps after clock tree synthesis |
| `ptr_exp` | Setup repaired with 50 ps and hold with 20 ps to spare (`SETUP_SLACK_MARGIN`, `HOLD_SLACK_MARGIN`) | With 20 ps, the position-table address path from the increase inputs had +17.9 ps after global routing and −12.1 ps after detailed routing, and with 10 ps of hold margin one flop-to-flop path of the position pipeline ended at −0.1 ps at BC |
| `ptr_ctl` | Pins on every fourth track of M4 to M7 | With the platform's settings its 2,770 pin bits, most of them host response buses, took every second M4 and M5 track along the left and bottom edges, and detailed routing stopped with several times the violations of other units |
| `ptr_ctl` | Placement density 0.4 | At 0.5 its read-select cells packed up to 1,550 signal pins into a 10 µm square against 1,270 on `ptr_chk` and filled only two thirds of the core. At 0.4 its pins per area match `ptr_chk` and 15% of the core is spare |
| `ptr_ord` | Macros 5 µm apart with a 1 µm blockage | As on `ptr_exp` |
| `ptr_ord` | Core 45% used | At 25% the core was 854 µm square and the worst setup slack after placement was −1,490 ps, mostly in wires between macros and to the ports. At 45% it was −702 ps (see Known issues) |
| `ptr_ref`, `ptr_exp`, `ptr_ord` | M1 to M2 rail cuts every 0.216 µm (`PTR_RAIL_CUT_PITCH`) | Router memory (see below) |

Every unit but `ptr_exp` repairs hold with 10 ps to spare
(`HOLD_SLACK_MARGIN`), because detailed routing moves the slack at the
macro data pins by several picoseconds after repair. The repair after
global routing also times clock wires estimated from the global route, and
at BC the routed clock tree comes out faster than that estimate, more at
the flops than at the macros (37 ps against 12 ps on `ptr_fb`). The
estimate also overstates the wire from an output buffer to its port (on
`ptr_ref` an output repaired to +21.3 ps ended at −1.4 ps). `syn/grt_guard.tcl`
therefore reads `syn/constraint.sdc` with `PTR_HOLD_GUARD` set for that
repair, which adds 30 ps to the hold uncertainty at every macro clock pin
and tightens every output's minimum delay by 30 ps, and reads it again without the guard
afterwards, so that every later step and the final figures use the budgets
as they stand. Every macro input needs 50 ps of hold, so
`syn/repair_limit.tcl` lets timing repair add buffers up to 40% of the
instances rather than 20%.

Detailed routing of a 20,000 to 35,000-cell unit takes one to three hours
and 7 to 14 GB, and the thread count barely changes the memory. The router
works on regions about 4 µm square, up to 1,024 of them at a time, and
keeps the design-rule checker of each region, with every shape in and
around it, until the whole batch is done. The platform's grid joins the M1
and M2 rails with a cut every 0.036 µm, 10.5 million cuts on `ptr_ref`,
and with them the router of `ptr_ref` passed the 24 GB of this host in its
first pass. On the three largest units the cuts are 0.216 µm apart (1.75
million on `ptr_ref`), and `check_power_grid` still passes on both nets of
`ptr_ref` rebuilt that way after global routing. Only one large unit should
route at a time on a 24 GB host, so keep `PNR_JOBS` at 1 there. A plain
`make pnr` lays the eight units out one after another and takes most of a
day.

The table gives the newest run of each unit, with times in ps. A run is
named by the revision it was made from, and the RTL of each unit has not
changed since its run.

| Unit | Revision of the run | Cells (macros), area | Setup WNS / TNS at WC, BC | Hold WNS / TNS at WC, BC | DRC | Unrouted, open pins | Power grid | Result |
|---|---|---|---|---|---|---|---|---|
| `ptr_ingress` | 4884608 | 9,277 (2), 1,237.2 µm² | +58.7 / 0, +207.4 / 0 | +41.1 / 0, +8.0 / 0 | 0 | 0, 0 | VDD, VSS passed | Clean |
| `ptr_chk` | c4d1025 | 25,514 (4), 3,333.0 µm² | +52.8 / 0, +159.2 / 0 | +44.4 / 0, +6.3 / 0 | 0 | 0, 0 | VDD, VSS passed | Clean |
| `ptr_egress` | b981c12 | 22,136 (6), 3,490.2 µm² | +64.5 / 0, +215.5 / 0 | +38.7 / 0, +3.7 / 0 | 0 | 0, 0 | VDD, VSS passed | Clean |
| `ptr_fb` | 2e14278 | 32,985 (2), 4,305.4 µm² | +19.3 / 0, +213.0 / 0 | +41.9 / 0, +5.8 / 0 | 0 | 0, 0 | VDD, VSS passed | Clean |
| `ptr_ref` | 9c0e9df | 74,480 (46), 36,865.5 µm² | +37.2 / 0, +191.1 / 0 | +39.2 / 0, +3.8 / 0 | 0 | 0, 0 | VDD, VSS passed | Clean |
| `ptr_exp` | c4d1025 | 80,652 (87), 33,193.2 µm² | +26.7 / 0, +210.4 / 0 | +20.0 / 0, +9.1 / 0 | 0 | 0, 0 | VDD, VSS passed | Clean |
| `ptr_ctl` | 53a6dde | 33,433 (0), 4,081.9 µm² | +51.2 / 0, +226.1 / 0 | +27.0 / 0, +3.2 / 0 | 0 | 0, not counted | VDD, VSS passed | Clean |
| `ptr_ord` | None whole | See Known issues | | | | | | Fails setup |

The run of `ptr_ctl` predates three changes of the flow: the count of open
pins, the empty run folder, and the 30 ps hold guard at outputs during the
repair after global routing (10 ps before). Their figures were taken as the table gives them, and the new
checks have not been run on them.

### Cells per submodule

`make cells` synthesizes a unit alone at the minimum sizes twice: once
flattened, as `make pnr` lays it out, and once with the unit's own
submodules kept, which gives the cells of each submodule. Keeping the
submodules stops optimization across their ports, so the kept total is the
larger. Cells include the macros. The tables compare revision 7f41e4f with
revision 6505aa4, both from `make cells` with one thread.

| `ptr_exp` | Cells, 7f41e4f | Cells, 6505aa4 | Macros |
|---|---|---|---|
| Flattened, as laid out | 57,718 | 37,545 | 87 |
| Submodules kept | 60,417 | 39,205 | 87 |
| `ptr_exp` outside its submodules | 2,752 | 2,752 | 0 |
| `u_position` (`ptr_exp_position`) | 42,432 | 21,539 | 72 |
| `u_exposure` (`ptr_exp_exposure`) | 15,233 | 14,914 | 15 |

| `ptr_ord` | Cells, 7f41e4f | Cells, 6505aa4 | Macros now |
|---|---|---|---|
| Flattened, as laid out | 59,919 | 47,860 | 52 |
| Submodules kept | 74,516 | 63,029 | 52 |
| `ptr_ord` outside its submodules | 1,803 | 1,876 | 0 |
| `u_keys` (`ptr_ord_keys`) | 14,171 | 16,972 | 32 |
| `u_pipe` (`ptr_ord_pipe`) | 12,679 | 12,879 | 16 |
| `u_faults` (`ptr_ord_faults`) | 7,904 | 7,798 | 0 |
| `u_age` (`ptr_ord_age`) | 2,524 | 3,470 | 2 |
| `u_walk` (`ptr_ord_walk`) | 252 | 2,333 | 0 |
| `u_expire` (`ptr_fifo`, new) | — | 2,225 | 0 |
| `u_free` (`ptr_ord_free`) | 2,223 | 2,092 | 2 |
| `u_key_write` (`ptr_ord_key_write`) | 6,144 | 2,013 | 0 |
| `g_record[0]` to `g_record[4]` (`ptr_ord_record`), each | 4,550 to 4,615 | 1,447 | 0 |
| `u_host` (`ptr_ord_host`) | 1,406 | 1,419 | 0 |
| `u_track` (`ptr_ord_track`) | 1,253 | 1,233 | 0 |
| `u_key_errors` (`ptr_ord_key_errors`) | 984 | 1,149 | 0 |
| `u_match_hash` (`ptr_ord_hash`) | 333 | 335 | 0 |

### Power grid

The project's power grid (`syn/pdn.tcl`) is the platform's grid with M5
strap pairs of each macro's own, 0.12 µm wide, 2.16 µm apart and starting
0.5 µm inside the macro's edge. The platform's grid alone joins a macro's
M4 supply pins only to the core M5 pairs, which repeat every 5.4 µm, so a
`fakeram7_64x21` (5.5 µm wide) is usually joined through one via column
per net. The macro straps replace the core pairs over the macro, so every
macro gets the same joints wherever it is placed. Every `fakeram7_64x21`
then has three via columns per net, every 8.4 µm wide macro four and every
`fakeram7_2048x39` ten. On `ptr_ref`, pdngen drops 13 stacks of M5 to M6
vias of VDD (PDN-0195) where core M5 stripes end 2 µm below a row of
macros. `check_power_grid` still passes, because those stripes meet other
M6 stripes.

On `ptr_ref`, `ptr_exp` and `ptr_ord` the M1 and M2 rails are joined by a
cut every 0.216 µm, where the platform places one every 0.036 µm (Unit
layouts gives the reason). The `make grid` rows below were run with the
platform's rail cuts.

`make grid` checks the flow's `2_floorplan.odb` of each unit and writes
`grid.log` beside it. A failed check makes the target fail. The checks
below were run before any cell placement, with the macros placed by the
flow at the halo of `syn/config.mk` or at the one given to
`scripts/grid.sh`. The platform's rows were run with `PDN_TCL` set to the
platform's `grid_strategy-M1-M2-M5-M6.tcl`, except the one at the 5 µm
halo, which was rebuilt by `syn/grid_shift.tcl` at no shift. Via columns
are the fewest on any macro, for either net.

| Unit | Macros | Macro placement | Grid | Fewest via columns | `check_power_grid` VDD and VSS |
|---|---|---|---|---|---|
| `ptr_egress` | 6 | Halo 2 µm | Platform | 1 | Passed |
| `ptr_egress` | 6 | Halo 2 µm | Project | 3 | Passed |
| `ptr_egress` | 6 | Halo 5 µm (`MACRO_PLACE_HALO="5 5"`), macros on other edges and turned | Platform | Not counted | Passed |
| `ptr_egress` | 6 | Halo 5 µm, as above | Project | 3 | Passed |
| `ptr_ref` | 46 | Halo 10 µm | Platform | 1 | Passed |
| `ptr_ref` | 46 | Halo 10 µm | Project | 3 | Passed |

With the platform's grid, every `fakeram7_64x21` of both units and each
`fakeregfile_64x64` of `ptr_egress` hangs on a single via column per net.
The check passed at these placements, but it fails when the macros are
moved a little. `syn/grid_shift.tcl` rebuilds the grid of a floorplan
before its power grid (`2_3_floorplan_tapcell.odb`) with every macro moved
right by each of a list of shifts, and checks it. On
`ptr_egress`, a shift of 0.875 µm left the VSS pins of one
`fakeram7_64x21` (`u_seq.g_table[0]`, column 0) unconnected with the
platform's grid, and shifts of 0.68, 0.88, 0.885, 0.89, 1.5, 2.7 and 4.1 µm
passed. The project's grid passed at all eight.

## Known issues

- Layout: `ptr_ord` misses setup by far, so `make pnr` fails. Its
  layouts stopped short of routing, and the figures are the flow's own
  reports at WC with wires estimated from placement:

  | RTL | Core | After placement, WNS / TNS | After clock tree synthesis, WNS / TNS |
  |---|---|---|---|
  | f83d5b0 | 25% used, 854 µm square | −1,798.6 / −1,037,154 ps | −1,381.7 / −1,060,186 ps |
  | b981c12 | 25% used | −1,490.4 / −497,947 ps | −1,251.5 / −712,814 ps |
  | b981c12 | 45% used, 637 µm square | −701.7 / −100,415 ps | Not run |

  The first run went on into global routing, where timing repair stood at
  −1,206 ps after 70 minutes when the host's memory limit ended it, so it
  is not counted as an attempt. The second was run to clock tree synthesis
  and the third to placement, to measure the changes between them. No
  layout with the 45% core has been routed. Before placement the unit alone
  had +179.2 ps (`make cells`, revision 6505aa4), so the logic of its worst
  paths takes most of the cycle and the wires across a field of 52 macros
  take the rest. The RTL of b981c12 no longer sends `rst_n`, `phase` or
  `op_valid` into the table enables and the data-table address, and no
  longer takes a key record's outputs through its load multiplexer. What
  fails at placement at 25% is mostly the key-table read data, which in the
  same cycle is checked, corrected and written back, loaded into the key
  records and classed into the key-error fault (worst −1,490 ps), the
  `match_clord` and `match_valid` inputs to the key-table address, the
  `age_timeout`, `commit_accept` and `op_valid` inputs to the age queue,
  free-slot list and data table, and flop-to-port paths that cross the
  core. The key-table paths need the decode and the fault classing moved
  into a cycle of their own, which changes when a corrected word is
  written back and has not been done.
- Layout: `ptr_ctl` was not laid out again after the flow changes listed
  under Unit layouts. Until it is, `make pnr` at this revision has passed
  for every unit but `ptr_ctl` and `ptr_ord`.
- Power grid: on the floorplan of `ptr_ord` (`make grid`) every macro was
  joined, but the VDD check failed on one row of standard cells under a
  row of macros. The rows ended 2 µm from the macros, where the grid cuts
  its M5 stripes, and pdngen dropped every M2 to M5 via on that row's rail
  (PDN-0195). `syn/config.mk` ends the rows 2.3 µm from the macros, which
  kept every via on a rebuilt copy of that floorplan. A full `make grid` of
  `ptr_ord` with this setting, about 45 minutes and 14 GB, has not been
  run, and its VSS check has never run.
- `ptr_ord` is still past its 40,000-cell aim at the minimum sizes: 47,860
  cells and 52 macros flattened on revision 6505aa4
  (`make cells CELL_UNITS=ptr_ord`), down from 59,919 on revision 7f41e4f,
  and 47,502 in the synthesis step of its layout on revision b981c12. The
  breakdown below is that of 6505aa4.
  The order records no longer hold key words (each record fell from about
  4,600 cells to 1,447, and the key write stage from 6,144 to 2,013), but
  the concurrent mass cancel and the age-queue slot check added about 5,000
  (`u_walk` 2,333, the 16-entry expiry FIFO 2,225, `u_age` 3,470). What is
  left is mostly the key table with its 32 decoders and placement search
  (16,972), the data-table pipeline (12,879) and the six fault queues
  (7,798). This was the second reduction of the unit. A third try
  reached 45,965 (`make cells`) with a SECDED decoder that classes the
  syndrome by its weight and a FIFO head read through an AND-OR select. It
  was not merged, because both modules are in every unit and would change
  the RTL of units already laid out. `ptr_exp` meets the
  aim with 37,545 cells. Neither unit has been laid out whole, and no size below
  the minimum has been tried.
- `ptr_ctl` keeps its 16-entry error log in flops, which takes 19,481 of
  its 28,634 cells (`make cells CELL_UNITS=ptr_ctl`, revision 6505aa4).
- Started from X, the gate-level `smoke` test fails at cycle 5,392 with X
  in the ECC bit of `TBL_STATUS`. The X comes from data flops of `ptr_exp`
  that are never written before then and that the RTL never selects for an
  order's position op, but that the netlist merges into the new net
  position through logic the cell models evaluate to X. The test therefore
  starts every flop at a random bit and the clock low, while the reset
  checks still start from X (Gate-level simulation in the verification
  plan).
- The write mask polarity of `fakeregfile_64x64` is not given by its LEF or
  Liberty. `ptr_regfile` ties the mask high on the assumption that a set
  bit is written, as the simulation model does.
- Mutants: rows 1, 3, 7, 8, 12, 20, 28 and 29 of `dv/mutants.tsv` are proved
  equivalent by eqy in `make formal` (7 only under the phase rules of
  `ptr_top`, 1 only while `ptr_ctl` sends one host request at a time).
  Row 21 is waived because it differs only for an open order whose executed
  quantity is above its total, which the order table never holds (the
  `mres_open_within_total` assertion checks that in every simulation). The
  proof of row 1 covers `ptr_ord_host` alone, and its harness compares the
  op, slot, way and buckets of a host command only in the cycles in which
  `ptr_ord` grants it the key port or the data slot. The `ptr_host_slot`
  tasks of `make formal` prove that the slot, which `ptr_ord_pipe` also
  takes as the expected slot of every op but an expiry, acts on the
  pipeline only through ops issued on a host grant. That `ptr_ord` acts on
  the op, way and buckets only on a grant is seen in its RTL and is not
  proved. A free key record and the scrub bucket register load the host
  key and buckets in every cycle, but a grant loads them again before they
  are read.
- On two cores CI spends most of its time building models. On revision
  5cad20d the tests started about 67 of its 82 minutes in, after the
  coverage models, the mutants and the proofs, and they took 15 minutes.
  That leaves 8 minutes of the 90-minute target.
- A full-bucket reject (table full while free data slots remain) is tested
  at the top level on the minimum build only. `full_bucket_reject` fills
  every way of one key's four candidate buckets with 18 orders chosen with
  the specification's hash, and passes: the key is refused with reason 0x1A
  while other keys are still placed, and is accepted into the way that a
  cancel and its cancel-ack free. The cases next to it are tested at the top
  level and pass:
  `seq_error_generated_cancel` (an outbound sequence error read by a mass
  cancel's generated cancel), `seq_error_poisoned_session` (inbound and
  client sequence errors on frames whose session entry is uncorrectable),
  `feedback_poisoned_session` (a fill whose session entry turns
  uncorrectable as it arrives) and `clear_way_race` (clear way against a
  cancel, a duplicate new order, a new order that takes the cleared way and
  a fill, from surely before to surely after the command). The scrubber
  passes a sequence entry far sooner than the walker sends a cancel, so
  `seq_error_generated_cancel` plants the error again after every scrubber
  rewrite and the global scope also goes into reject-new during that test.
- A feedback frame whose session entry is uncorrectable is dropped, logged
  and puts the global scope into reject-new, as the specification says. The
  gate has no way to apply the lost fill or cancel-ack later, so the host
  must correct the order and the account's exposure and positions by hand.
  Only a fill has been tested this way. An ack, cancel-ack or exchange
  reject takes the same path in `ptr_fb`, which drops the frame before its
  type matters.
- Tables of 1,024 entries use a whole `fakeram7_2048x39` macro each, half
  empty.
- The scrub-neighbour tests still drain the gate before they read
  `CNT_ECC_SINGLE`, although the specification now bounds a count at 32
  cycles after its read.
- `ptr_exp` queues its fault events in three small FIFOs, one per kind,
  where it used to hold one event of each kind and let a new one replace
  it. A position corrected-word event could be lost that way when a full
  event and an exposure event were held ahead of it. Its cell counts above
  predate this change.
- The age queue keeps each request's data slot in a second RAM column, so
  the queue of `ptr_ord` now takes twice the macros it did. The slot column
  is checked when a request reaches the head but not scrubbed, because each
  word lives no longer than its request. The `make cells`, `make gls` and
  `make synth` cell counts include it.
- A walker pass takes up to 8 × `NUM_ORDERS` cycles when requests expire at
  the full request rate, because expiry marks take read cycles ahead of the
  walker. Mass-cancel completion and the order-table scrub slow down with it.
