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
`make lint elab formal mutants test`.

## Measured results

Every figure below comes from the make target named in its row. The targets
are the customer's figures. Rows marked with an earlier revision were not
measured again on this one.

MEASURED_TABLE

## Known issues

Each of these is described with its cause and its test in
`doc/known_issues.rst`.

- The large build's layout misses setup at the slow corner by 0.456 ns on
  the SRAM macro's scrub write-back path. KLayout DRC and LVS did not finish
  within their limits on either build, and the small build's equivalence
  check gave no answer.
- A planned handover's first duty step is 29 to 40 duty LSB against the 24
  the tests allow, with the rail inside ±1 % and no pulse lost.
- An open phase or stuck sensor woken by a new owner is retired again after
  3,500 to 6,000 cycles, against a figure that the specification no longer
  states. A standby just out of reset that takes over at 48 A without an
  image does not bring the rail up within 500 us.
- A DPWM channel shed for less than a period shows a one-count width error
  afterwards (`dpwm_n_change_randcfg_small`).
- Coverage is not in CI and was not run on this revision. The ownership
  proof is bounded and a phase fault in the takeover cycle can be lost
  (`drive_gate_fault`).
- 19 mutants survive without a killing test or a proof.
- RETIRED roles are lost on a reset of a lone controller unless the host
  writes `RETIRE` again.
