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
  states, bank switching and anti-windup at the duty clamps and at the
  current limit. ADC sample to duty register in 7 cycles.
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
  unplanned takeover. The claim holds one owner with up to 100 ns of delay
  on the shared line. The ownership and retirement protocols are
  model-checked (`make model`).
- Voted synchronizers on `stage_ready`, the shared line, `rail_en` and the
  reset, and a minimum low time on `rail_en`.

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

Every figure below was measured on this revision by the make target named
in its row, and the targets are the customer's figures. This revision has
every feature of the customer's list and no known data corruption or hang.
Its misses are listed under Known issues.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Compensator against double-precision lfilter, 100,000 random samples per bank | 99.9 % within 1 duty LSB, never more than 2 | 100.000 % within 1, largest 0.781 (bank 0) and 0.883 (bank 1) | `make test` (`comp_lfilter_bank0`, `_bank1`) |
| 12 A to 36 A load step in 1 us, undershoot | at most 35 mV | 12.2 mV (11.1 to 13.6 mV over 94 places of the step against the sample grid and the switching period) | `make test` (`top_load_step`, `top_load_step_at*`, `top_sweep_step_*`) |
| Same step, settling to within ±1 % | at most 25 us | 5.4 us (4.7 to 7.2 us over the same places) | `make test` (`top_load_step`, `top_load_step_at*`, `top_sweep_step_*`) |
| ADC sample to every channel's duty register | at most 8 cycles | 7 cycles | `make test` (`top_latency`) |
| Phase failure at 48 A, spare cover | within 500 us | 50.7 us (50.7 to 51.9 us over 24 share cases) | `make test` (`top_spare_swap`, `top_swap_share_*`) |
| Same, rail during the swap | within ±3 % | 793.7 to 808.1 mV (786.0 to 810.1 mV over the share cases, small build included) | `make test` (`top_spare_swap`, `top_swap_share_*`) |
| Same, phase shares | within 10 % of average | 1.8 % (1.2 to 7.2 % over the share cases) | `make test` (`top_spare_swap`, `top_swap_share_*`) |
| Phase fault detectors, fault to retirement | spare cover within 500 us | 32 to 1,962 cycles over the passing cases; three small-build cases miss their share or rail limits (known issues) | `make test` (`top_detect_*`) |
| Phase faults with drawn phase resistances (2 to 4 mOhm), at full load, in the load step and as its all-on starts, repeated on one rail and with ADC noise | rail within ±3 %, shares within 10 %, spare cover within 500 us | large build: 146 of 147 pass, rail 775.8 to 822.0 mV; small build: 138 of 156 pass, rail 762.8 to 824.6 mV (known issues) | `make test` (`top_fault_*`, `top_sweep_fault_*`, `top_detect_*`, `top_case_fault_*`, `top_case_short_repeat_*`) |
| Margining | exactly 5 % (840 and 760 mV at 800 mV) | reference 840 and 760 mV exactly | `make test` (`top_margin`) |
| 1 A load | one phase in pulse skipping | one phase switching | `make test` (`top_light_load`) |
| 1 A load, gated clock enables | at most 15 % of cycles | compensator 0 %, balance 8.3 %, scrub 12.5 %, telemetry 6.25 % | `make test` (`top_light_load`) |
| Single upset repaired | within one 4,096-cycle pass | voted registers 1 cycle, stored words at most 1,896 cycles, no pulse outside the on and off bounds, log unchanged | `make test` (`top_upset_*`) |
| Interleave offsets for five and seven phases | within 1/16 count | at most 0.035 count | `make test` (`top_interleave_n5`, `_n7`) |
| Planned handover | rail within ±1 %, no pulse lost (the tests' figures) | passes at 12 to 48 A, in the small build, at dead time 15, at the duty clamp and at the longest and shortest period; the first duty step is 0 to 1 LSB at 12 to 48 A, in the small build and at the longest period, 19 LSB after a swap, 36 LSB at 1 A and 26 LSB with eight drifting phases (known issues), and 39 to 40 LSB at dead time 15, at the duty clamp and at the shortest period, where the tests set no limit | `make test` (`top_xs_handover_*`) |
| Shared-line delay between the twins | one owner | one owner at up to 100 ns one way, either controller ahead by up to 11 cycles, clocks in phase or 6.25 ns apart | `make test` (`top_xs_line_race_*`, `xs_core_claim_race_delay*`), `make model` |
| Standby during a planned handover | no XS_LINK while every frame arrives | none at periods 192 and 255 | `make test` (`top_xs_offer_link`, `xs_core_handover_peer_alive_*`) |
| Owner death | reported | claim 14.7 to 14.8 us after the death (9.8 us in the small build), dip 8.9 mV (1 A), 109.4 mV (12 A), 406.0 mV (48 A), back within ±1 % in 38, 52 and 160 us | `make test` (`top_xs_death_*`) |
| Stuck or open phase woken by a new or restarted owner, start of its count to RETIRED | 1,336 cycles (stuck), 2,104 cycles (open) at the reset configuration | within both in every case | `make test` (`top_xs_retire_twin_*`, `top_xs_lone_reset_forget_*`, `top_xs_random_7`, `_forget_1`) |
| Tests | every test passes, or fails only on a check listed with its bound | 1,351 tests: 1,310 pass, 41 fail only on the checks listed for them in `dv/known_issues.txt` (doc/known_issues.rst) | `make test` |
| Line and branch coverage | 90 % of lines and of branches, every cover point hit, every test that passes in the simulator passing in Verilator | not run on this revision; the last run measured 98.9 % of lines and 97.7 % of branches with every cover point hit, and failed its target on tests that pass in the simulator and fail in Verilator, so coverage is not in CI | `make coverage` |
| Proofs | full where possible | drive gate (the takeover-cycle fault included) and compensator proved in full, ownership pair to 40 cycles and with a delayed shared line to 64 cycles, event path to 24 cycles, 19 tasks pass | `make formal` |
| Mutants | every row killed, proved or listed | 169 rows: 153 killed, 14 proved equivalent with eqy, 1 waived, 1 survivor listed with its reason | `make mutants` |
| Synthesis, SG13G2 slow corner, 80 MHz | no negative slack | large +0.607 ns, 166,646 cells, 24,736 flops; small +0.638 ns, 127,405 cells, 19,327 flops | the synthesis step of `make pnr`, with the script and settings of `make synth` |
| Layout of the whole large build, SG13G2 slow and fast corners, 80 MHz, no derate | every net routed, no router DRC or antenna violation, no negative setup or hold slack | every net routed, 0 DRC, 0 antenna; setup +1.859 ns (slow) and +5.749 ns (fast), hold +0.466 ns (slow) and +0.075 ns (fast); 6.51 mm2 core at 44.9 %, 193,553 cells, 24,736 flops, one SRAM macro | `make pnr` |
| Equivalence of the routed large build with its RTL | proved | proved from a reset, registers not paired, with the checker's control rule off for the voted reset net (tools/README.rst) | `make pnr` |
| Layout of the whole small build, same corners | as above, and equivalence proved | every net routed, 0 DRC, 0 antenna; setup +2.555 ns (slow) and +6.006 ns (fast), hold +0.401 ns (slow) and +0.147 ns (fast); 4.93 mm2 core at 45.6 %, 149,134 cells, 19,327 flops; equivalence proved from a reset as for the large build | `make pnr` |
| Routed large netlist from unknown state, reset and a 12 A to 36 A step | same figures as the RTL | every control output known in the 64 cycles after reset; 12.24 mV undershoot and 5.36 us settling, equal to the RTL run, 25 checks pass | `make gate` |
| KLayout DRC and LVS of the routed GDS | clean, LVS where it ends within two hours | not run on the release layouts; on an earlier layout both were stopped at their time limits without a verdict (small build DRC 4,200 s, large build DRC 1,613 s) | `pnr/signoff.sh` |

## Known issues

Each of these is described with its cause and its test in
`doc/known_issues.rst`.

- KLayout DRC and LVS have no verdict. The large build meets timing from the
  netlist built under the 20 % synthesis margin; from a netlist built
  without it an earlier layout missed by 0.456 ns on the SRAM macro's scrub
  write-back path.
- Phase failures in the small build miss their limits in 18 of its 156
  fault and detector tests. On two phases at 24 A the pulse-by-pulse limit
  cuts both remaining phases until the spare, ready 10 us after bias,
  takes its share, so the rail falls to 773.2 to 775.9 mV, and with 1 to
  1.5 mV rms of ADC noise a fault in the 6 A to 18 A step dips to 762.8 to
  766.7 mV. An open phase's own dip starts an all-on before its retirement
  and the rail peaks at 824.6 mV. Seven share spreads of 10.0 to 16.6 %
  remain because the trims learn from the spare's rise after it joins, and
  so does one of 11.2 % at 2 A per phase in the large build
  (`top_xs_retire_twin_open_12a_50us_lost`). In
  the large build the fifteenth of fifteen repeated high-side shorts on one
  rail dips to 775.8 mV (`top_case_short_repeat_s482`).
- A planned handover's first duty step is 36 LSB at 1 A and 26 LSB with
  eight drifting phases against the 24 the tests allow, with the rail
  inside ±1 % and no pulse lost, and the two loop words differ by 38 LSB
  after a load step just before the OFFER.
- A start on four phases into 48 A (12 A per phase against the 9 A
  rating) does not come up: every phase runs at the pulse-by-pulse limit,
  the integrator holds, and UV trips once the ramp's stall limit ends RAMP
  (`top_startup_load_48a_n4`). The test's later loads regulate after the
  hiccup.
- At the reset ramp rate of 0.8 mV/us a light start in diode emulation
  in the large build peaks at 810.1 mV from 770 mV against 808 mV
  (`top_prebias_near_770_div100`). On one phase at 1 A and 2 mV/us a
  start from 0 V peaks at 809.7 to 813.2 mV in the large build
  (`top_one_phase_start_0v`, `top_case_hiccup_*`), and hiccup restarts
  from 773.5 to 775.6 mV, which run in diode emulation, at 808.2 to
  810.4 mV (`top_one_phase_restarts`). Two phases with dead time 15 trip
  UV on a 12 A step (`top_random_small_s7`).
- Tracking falls in RAMP at 3 A can pull a phase past the 10 A negative
  limit and raise NEG_CURRENT: falls of 19 and 21 mV reach -10.2 A, and
  single falls of 150 and 300 mV reach -10.20 to -10.27 A in both builds,
  with the output inside ±1 % after the later rise
  (`top_tracking_falls_small_d12`, `top_sweep_track_falls_small_s1`,
  `top_tracking_fall150`, `top_tracking_fall300` and their `_small` twins).
- An unplanned takeover claims 14.7 to 14.8 us after the owner's death,
  because of the 19 us heartbeat timeout that a handing-over owner's
  frames need, and the rail dips 406 mV at 48 A.
- An open phase or stuck sensor woken by a new or restarted owner is retired
  within the specification's bound after the start of its count, but that
  start came up to 6,470 cycles after the phase's first pulse in the
  tests, and for an open phase the specification gives no figure for it.
- The ownership proofs are bounded (40 cycles, and 64 cycles with a delayed
  line), and the long set does not reach the reclaim with the new claim
  lengths.
- One mutant survives without a killing test or a proof (M100).
- Line and branch coverage was not run on this revision and is not in CI,
  because its last run found tests that pass in the simulator and fail in
  Verilator (`dv/known_issues_verilator.txt`).
- RETIRED roles are lost on a reset of a lone controller unless the host
  writes `RETIRE` again.
