# Tikopia-DPC

Tikopia-DPC is a digital multiphase buck controller for the 0.8 V, 48 A core
rail of a radiation-tolerant FPGA. It is hand-written SystemVerilog for one
80 MHz clock in IHP SG13G2, in a large build (eight channels, 64-entry fault
log) and a small build (four channels, 16-entry log) from one top,
`tk_dpc_top`.

```
                 +---------------------------- tk_dpc_top -------------------------------+
  APB4 --------->| tk_cfg  shadow/active SECDED registers, 2 coefficient banks, status  |
                 |   |  config structs to every unit          ^ scrub port               |
                 |   v                                        |                          |
  adc_valid ---->| tk_vloop  spike filter, AVP, 3p3z --u[n]--> tk_dpwm  mixer, offsets,  |--> stage_pwm[N]
  adc_error      |   | filtered error (cycle 2)                 8 channels, guard, gate  |--> stage_pwm_en[N]
  adc_ref_code <-|   +--> tk_transient  all-on / blank ------->    ^   ^                 |
                 |   +--> tk_protect  OV UV OC OT, hiccup, log     |   |                 |
                 |   +--> tk_seq  reference, pre-bias, ramp, pgood-+   |                 |--> pgood, irq
  stage_isense ->| tk_balance  averages, trims, phase OC, detectors -->|                 |
  stage_temp --->|   +--> tk_phase_mgr  roles, retire, swap, shed, skip --> stage_bias_en[N]
  stage_ready -->| voted synchronizers                                                   |
  drive_line --->| tk_redund  cross-strap link, drive ownership, state mirror           |--> drive_oe, drive_claim
                 | tk_scrub  walks every SECDED word, CRC, TMR counts                    |
                 | tk_telemetry  averages, min/max, energy and charge, gated per sample  |
                 +-----------------------------------------------------------------------+
```

## Features

- APB4 slave with shadow registers, an atomic commit, PSTRB and PSLVERR, and
  a C header in `include/tk_dpc_regs.h`.
- SECDED protection of the registers, both coefficient banks and the fault
  log, with a scrub engine that repairs a single error within one
  4,096-cycle pass.
- Every control state machine, every counter that decides a transition and
  every register that holds a fault event on its way to the log in
  triple-voted registers. Every output port is driven from a flop, voted
  where it decides drive.
- Voltage loop with spike rejection, AVP load line and a three-pole
  three-zero compensator on two 18x18 multipliers with saturating 24-bit
  states, bank switching and anti-windup. ADC sample to duty register in 7
  cycles.
- DPWM with eight channels, 0.78125 ns average resolution by 4-bit
  sigma-delta dither, dead time, minimum on and off times, and interleave
  offsets for any phase count from 1 to 8.
- Phase manager with retirement, spare swap, shedding and adding with
  hysteresis, pulse skipping and a host retire mask.
- Current balance with trims, per-phase and negative current limits, and
  stuck-sensor, open-phase and shorted-phase detectors.
- Transient path with all-on and blanking and a bumpless handback.
- Sequencer with pre-biased start, tracking, 5 % margining, power-good and
  soft stop. Protection with OV (and a discharge of an output parked above
  it), UV, total and per-phase overcurrent, overtemperature, bounded hiccup
  retries and a timestamped fault log of 64 entries (16 in the small build),
  kept in an SG13G2 SRAM macro in the large build.
- Telemetry of averaged Vout, Iout, per-phase current and temperature,
  extremes, and energy and charge sums, with gated clock enables.
- Cross-strap redundancy over a 10 Mb/s CRC-protected link: heartbeats, a
  drive claim arbitrated on the shared line, a state mirror with the
  retired mask on every owner frame and an immediate RETIRE frame, planned
  handover with a drop limit derived from the owner's timing fields, and
  unplanned takeover. The ownership and retirement protocols are
  model-checked (`make model`).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The design, one folder per unit; `rtl/tk_dpc_large.f` and `rtl/tk_dpc_small.f` select a build from `rtl/tk_dpc.f` |
| `dv/` | Testbench, unit and top-level tests, bound checkers, reference model, proofs, mutant table, SRAM macro model |
| `doc/` | Specification (`interface.rst` and its parts), architecture, design review, sizing, synthesis and layout, verification, known issues |
| `syn/` | Timing constraints and the clock-gate cell binding |
| `pnr/` | Layout configs of both builds and the report script |
| `model/` | Murphi models of the ownership and retirement protocols |
| `scripts/` | Coefficient and balance sweeps, test runner, proof runner, mutant script |
| `tools/` | Everything specific to the team's synthesis, simulation, layout and equivalence tools (see `tools/README.rst`) |

## Build and test

```
make lint        # Verilator -Wall and slang, both builds
make test        # every unit and top-level test in the simulator
make elab        # synthesis lint: no latch, loop, undriven or multiply driven net, no unwaived warning
make formal      # proofs with SymbiYosys (doc/formal.rst)
make mutants     # the deliberate-bug table, each applied to a copy
make synth       # full-size synthesis at the SG13G2 slow corner, 80 MHz
make pnr         # whole-top layout, equivalence, DRC and LVS, outside CI (doc/synthesis.rst)
make gate        # the routed large build from unknown state, through reset and a load step
make model       # Murphi models (needs rumur)
make coverage    # line and branch coverage in Verilator (doc/coverage.rst)
make sweep       # compensator word-width sweep and coefficient table (needs SciPy)
```

CI runs `.ci/run`, which installs what it needs and runs
`make lint elab formal mutants test`. `make coverage` is not in CI while its
Verilator run fails tests that pass in the simulator (doc/coverage.rst).

## Measured results

This is release 1.0. Every figure below was measured on the release revision
by the make target named in its row, and the targets are the customer's
figures. The release has every feature of the customer's list and no known
data corruption or hang. Its misses are listed under Known issues.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Compensator against double-precision lfilter, 100,000 random samples per bank | 99.9 % within 1 duty LSB, never more than 2 | 100.000 % within 1, largest 0.781 (bank 0) and 0.883 (bank 1) | `make test` (`comp_lfilter_bank0`, `_bank1`) |
| 12 A to 36 A load step in 1 us, undershoot | at most 35 mV | 11.1 mV | `make test` (`top_load_step`) |
| Same step, settling to within ±1 % | at most 25 us | 12.4 us | `make test` (`top_load_step`) |
| ADC sample to every channel's duty register | at most 8 cycles | 7 cycles | `make test` (`top_latency`) |
| Phase failure at 48 A, spare cover | within 500 us | 50.7 us (50.7 to 51.9 us over 23 share cases) | `make test` (`top_spare_swap`, `top_swap_share_*`) |
| Same, rail during the swap | within ±3 % | 794.6 to 807.8 mV (786.0 to 811.6 mV over the share cases, small build included) | `make test` (`top_spare_swap`, `top_swap_share_*`) |
| Same, phase shares | within 10 % of average | 1.7 % (1.2 to 6.3 % over the share cases) | `make test` (`top_spare_swap`, `top_swap_share_*`) |
| Phase fault detectors, fault to retirement | spare cover within 500 us | 32 to 1,962 cycles over the passing cases; two small-build cases miss their share or overshoot limits (known issues) | `make test` (`top_detect_*`) |
| Margining | exactly 5 % (840 and 760 mV at 800 mV) | reference 840 and 760 mV exactly | `make test` (`top_margin`) |
| 1 A load | one phase in pulse skipping | one phase switching | `make test` (`top_light_load`) |
| 1 A load, gated clock enables | at most 15 % of cycles | compensator 0 %, balance 8.3 %, scrub 12.5 %, telemetry 6.25 % | `make test` (`top_light_load`) |
| Single upset repaired | within one 4,096-cycle pass | voted registers 1 cycle, stored words at most 1,896 cycles, no pulse outside the on and off bounds, log unchanged | `make test` (`top_upset_*`) |
| Interleave offsets for five and seven phases | within 1/16 count | at most 0.035 count | `make test` (`top_interleave_n5`, `_n7`) |
| Planned handover | rail within ±1 %, no pulse lost (the tests' figures) | passes at 12 to 48 A, in the small build, at dead time 15, at the duty clamp and at the longest and shortest period; the first duty step is 0 to 1 LSB at 12 to 48 A, in the small build and at both period limits, 35 to 36 LSB at 1 A and after a swap and 39 LSB with eight drifting phases (known issues), and 39 LSB at the duty clamp, where the test sets no limit | `make test` (`top_xs_handover_*`) |
| Owner death | reported | claim 9.5 to 11.5 us after the death, dip 7.1 mV (1 A), 89.1 mV (12 A), 349.9 mV (48 A), back within ±1 % in 33, 44 and 141 us | `make test` (`top_xs_death_*`) |
| Stuck or open phase woken by a new or restarted owner, start of its count to RETIRED | 1,336 cycles (stuck), 2,104 cycles (open) at the reset configuration | within both in every case | `make test` (`top_xs_retire_twin_*`, `top_xs_lone_reset_forget_*`, `top_xs_random_7`, `_forget_1`) |
| Tests | every test passes or is listed | 775 tests: 766 pass, 9 fail and are listed in `dv/known_issues.txt` with their reasons (doc/known_issues.rst) | `make test` |
| Line and branch coverage | 90 % of lines and of branches, every cover point hit, every test that passes in the simulator passing in Verilator | 98.9 % of lines (3,693 of 3,735), 97.7 % of branches (1,077 of 1,102), every cover point hit; the run failed its target because 11 tests that pass in the simulator failed in Verilator without a line in `dv/known_issues_verilator.txt`. Seven were testbench or checker faults and pass in both simulators now, and four are listed with their causes not traced in full; no full run has passed since, so coverage is not in CI | `make coverage` |
| Proofs | full where possible | drive gate (the takeover-cycle fault included) and compensator proved in full, ownership pair to 40 cycles, event path to 24 cycles, 18 tasks pass | `make formal` |
| Mutants | every row killed, proved or listed | 171 rows: 155 killed, 14 proved equivalent with eqy, 1 waived, 1 survivor listed with its reason | `make mutants` |
| Synthesis, SG13G2 slow corner, 80 MHz | no negative slack | large +0.520 ns, 163,428 cells, 24,281 flops; small +0.966 ns, 124,988 cells, 18,909 flops | `make synth` |
| Layout of the whole large build, SG13G2 slow and fast corners, 80 MHz, no derate | every net routed, no router DRC or antenna violation, no negative setup or hold slack | every net routed, 0 DRC, 0 antenna; setup +0.975 ns (slow) and +5.505 ns (fast), hold +0.479 ns (slow) and +0.085 ns (fast); 6.38 mm2 core at 45.0 %, 188,601 cells, 24,281 flops, one SRAM macro | `make pnr` |
| Equivalence of the routed large build with its RTL | proved | proved from a reset, registers not paired | `make pnr` |
| Layout of the whole small build, same corners | as above, and equivalence proved | every net routed, 0 DRC, 0 antenna; setup +2.221 ns (slow) and +5.823 ns (fast), hold +0.454 ns (slow) and +0.121 ns (fast); 4.83 mm2 core at 45.6 %, 146,587 cells, 18,909 flops; equivalence proved from a reset | `make pnr` |
| Routed large netlist from unknown state, reset and a 12 A to 36 A step | same figures as the RTL | every control output known in the 64 cycles after reset; 11.07 mV undershoot and 12.38 us settling, equal to the RTL run, 25 checks pass | `make gate` |
| KLayout DRC and LVS of the routed GDS | clean, LVS where it ends within two hours | not run on the release layouts; on an earlier layout both were stopped at their time limits without a verdict (small build DRC 4,200 s, large build DRC 1,613 s) | `pnr/signoff.sh` |

## Known issues

Each of these is described with its cause and its test in
`doc/known_issues.rst`.

- KLayout DRC and LVS have no verdict. The large build meets timing from the
  netlist built under the 20 % synthesis margin; from a netlist built
  without it an earlier layout missed by 0.456 ns on the SRAM macro's scrub
  write-back path.
- A planned handover's first duty step is 35 to 39 duty LSB against the 24
  the tests allow at 1 A, after a swap and with eight drifting phases, with
  the rail inside ±1 % and no pulse lost, and the two loop words differ by
  34 LSB after a load step just before the OFFER.
- Two small-build fault cases miss their limits: at 2 A per phase the
  balance trims' whole-LSB output leaves the shares 10.7 % apart, and at
  24 A an all-on that starts just before a phase's retirement keeps the
  loop's answer to the missing phase in its handback (828.3 mV against
  824 mV).
- A random draw at 751 mV with 1.5 mV of ADC noise leaves the ±1 % band
  (`top_random_uv_margin`, and `top_random_s3` in Verilator): noise on a
  standing error starts an all-on at a constant load, and its handback
  drives the current over the load.
- A start on four phases into 36 A or 48 A at 8 mV/us runs the ramp ahead of
  the output, because their total stays below the back-off threshold, and
  trips UV at the end of the ramp (`top_startup_load_36a_n4`, `_48a_n4`).
- An open phase or stuck sensor woken by a new or restarted owner is retired
  within the specification's bound after the start of its count, but that
  start came up to 6,470 cycles after the phase's first pulse in the
  tests, and for an open phase the specification gives no figure for it.
- The ownership proof is bounded to 40 cycles in `make formal`. The long
  set's check through a whole planned handover and its reclaim, and its PDR
  run, are undecided.
- One mutant survives without a killing test or a proof (M100).
- Six tests that pass in the simulator fail in Verilator
  (`dv/known_issues_verilator.txt`). Four of them were found by this
  revision's coverage run, which failed its target on them, so coverage is
  not in CI. Three of those miss a share-spread limit after a retirement by
  1.4 to 2.1 points with Verilator's noise draws, and one lone restart with
  two retired phases into 34.5 A does not come up.
- RETIRED roles are lost on a reset of a lone controller unless the host
  writes `RETIRE` again.
