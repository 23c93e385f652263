# Centralia-BDM

Centralia-BDM is a 32-context burst PSK demodulator for the regenerative UHF payload of a LEO data-collection satellite. It scans a 76.8 ksps complex band for carrier tones, assigns each new burst to a context, runs every busy context through one shared, time-multiplexed pipeline with per-context state in SRAM, and sends each burst out as a record of header words and 4-bit soft symbols. It demodulates BPSK, QPSK and OQPSK at 2,400 and 4,800 baud. The RTL is hand-written SystemVerilog for IHP SG13G2 with one 64 MHz clock.

```
 s_axis -> sample ring (8192 x 24) -> band scanner -> peaks -> allocator -> init tokens
                |   ^                                             |
                |   +-- read port: scanner frames, job fetch      | busy, release
                v                                                 v
            scheduler -> jobs -> front -> back -> frame sync -> record unit -> m_axis
            pointers,          DDS mix    MF, Farrow  UW, pilots   record SRAM,
            overrun            dec-by-4   loops       Es/N0, end   header, release
 APB4 -> registers (segments, thresholds, gains, counters, interrupt)   idle control
```

## Features

- AXI4-Stream sample input (12-bit I and Q) with a 64-bit sample count, and an 8,192-sample ring in one SRAM macro.
- 256-point FFT band scanner on one radix-2 butterfly with 300 Hz bins, 50% overlap, a four-frame moving sum, a per-bin noise floor with a bounded freeze, peak tests that hold 32 carriers 900 Hz apart, and three-point interpolation.
- Allocator with a 48-entry tone table, confirmation of new tones over several frames, one drop per dropped burst, a four-entry band segment table with shadow and commit, and per-burst settings copied at allocation.
- Shared pipeline of 64-sample jobs: DDS mixer, decimate-by-4, RRC matched filter, data-aided frequency and phase estimates, cubic Farrow interpolator, zero-crossing timing loop (first order until UW lock, second order after) and decision-directed carrier loop.
- Frame sync with UW search at four rotations (and two half-symbol alignments for OQPSK) and a magnitude test, Es/N0, mid-rise 4-bit soft values, and pilot checks at three offsets and both OQPSK alignments that end a burst as LOST on a slip or a loss, so that every pilot block of an OK record was found in place.
- Records on AXI4-Stream with status OK, LOST, NO_UW or OVERRUN, APB4 registers, counters and a level interrupt.
- Build options for a BPSK-only payload (`CBD_NO_QPSK`) and without the Es/N0 estimator (`CBD_NO_ESN0`).

The specification is in `doc/interface.rst` (ports, registers, record format) and `doc/architecture.rst` (units and arithmetic). The test plan is `doc/verification.rst` and the design review is `doc/design_review.rst`. This is not a release: the known issues below include misses of the BER, timing and power targets.

## How to run

The test command, which CI runs through `.ci/run`, is:

```
make -j8 lint test elab
```

`lint` runs Verilator and slang on the four shipped builds, `test` runs the unit and top-level tests, the model checks, the formal proofs and the planted-fault runs on fixed seeds, and `elab` runs the synthesis tool's elaboration check for latches, loops and undriven or multiply driven nets. Tests listed as known issues run at the end of `make test` and are reported without failing it.

Longer runs have targets of their own. `make curves` runs the BER, acquisition and loop figures on the model (about 24 CPU minutes in six processes). `make synth` synthesizes the default build with the SRAM macros and times it at the slow corner. `make power` takes the netlist of `make synth` and the activity of two top-level tests and reports OpenSTA's power (about 15 minutes). `make coverage` builds the testbench under Verilator and reports line and branch coverage. The tools that run each step and their versions are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| top-level records against the model | every word | 30 tests pass (23 in the default build, 4 in the reduced builds, 3 on the SRAM macro models), every record matched | `test-top-*` |
| 32 overlapping 4,800-baud bursts at 833 cycles per sample | no overrun, live edge within 40 ms | 32 records, no overrun, worst catch-up 493 samples (6.4 ms) | `test-top-capacity` |
| BER loss at 1e-3 (last crossing), BPSK 4,800 / 2,400 baud | 1.0 dB | 0.10 dB / 0.14 dB | `curves` |
| BER loss at 1e-3 (last crossing), QPSK 4,800 / 2,400 baud | 1.0 dB | 0.39 dB / 0.47 dB | `curves` |
| BER loss at 1e-3 (last crossing), OQPSK 4,800 / 2,400 baud | 1.5 dB | above 1e-3 up to 9.5 dB (miss) | `curves` |
| records with status OK and more than 10% of bits wrong | 0 | 0 in 5,320 bursts per BPSK and QPSK rate and 6,120 per OQPSK rate | `curves` |
| UW lock of BPSK at 6 dB at the right place, 4,800 / 2,400 baud | 99% | 100.0% / 100.0% of 2,000 | `curves` |
| false sync on noise only, per scanner frame | 0.1% | 0 of 20,000 frames at each rate | `false-sync` |
| frequency-estimate variance over the Cramér-Rao bound at 6 dB, 4,800 / 2,400 baud | 2 | 1.82 / 1.92 | `curves` |
| tracking phase variance over Bn T / (Es/N0), BPSK / QPSK / OQPSK at 4,800 and 2,400 baud | 1.5 | 1.02, 0.99 / 1.13, 0.93 / 1.13, 1.24 | `curves` |
| setup slack at 64 MHz, slow corner, default build with SRAM macros | 0 | +0.32 ns by the synthesis tool's estimate of the layout, -2.49 ns in the netlist as written (114 endpoints, -83 ns in all) | `synth` |
| cells, area and flops | none set | 219,584 cells, 7.77 mm2 (4.38 mm2 in 15 SRAM macros), 34,284 flops | `synth` |
| empty band over the 32-burst load, typical corner | 20% | 29.2% (38.1 of 130.4 mW), 25.0% at the nominal sample rate (miss) | `power` |
| scheduler proofs, 4 and 2 contexts | proved | tokens and grant bound by k-induction (depth 4), abort point and start samples by k-induction (depth 2) | `formal-scheduler` |
| record unit proof, 4 contexts | proved | order, whole records, release and no loss, bounded to 24 cycles | `formal-record` |
| allocator ownership proof, 4 contexts | proved | k-induction passes at depth 6 | `formal-allocator` |
| front stage, cycles per 64-sample job | about 672 | 642 | `test-front` |
| back stage, cycles per loop job, 4,800 / 2,400 baud | 688 / 640 | 679 / 631 (718 / 677 in three estimate jobs) | `test-back-4800`, `test-back-2400` |
| scanner, cycles per frame | 8,192 at 64 cycles per sample | 5,675 to 5,748 (6,562 with a stalled allocator) | `test-scanner-*` |
| 30 planted faults, drawn once across the units | each killed, proved equivalent or at most two waived | 26 killed, 2 proved equivalent, 2 waived | `mutants`, `mutant-proofs` |

RTL line and branch coverage was last measured before the loop, frame-sync and scheduler changes (96.5% of lines, 95.6% of branches) and has not been re-run on the current RTL. Layout, equivalence and gate-level simulation have not been run.

## Known issues

- OQPSK misses the BER target at both rates. About one burst in a hundred ends as LOST at its first or second pilot block between 8 and 9.5 dB, so the BER stays near 5e-3 (`curves`). Most of them lock the UW in alignment 0 with the timing about half a symbol off, so Q is paired with the previous symbol, and the rest slide half a symbol or slip a quarter turn after lock. The pilot checks catch every such burst, so none leaves as OK. The loop and pilot changes of this build were the two attempts on this figure.
- `curves-quick` fails on the OQPSK BER at 4,800 baud in the same way.
- A payload of 256 data symbols or fewer has no pilot block, so a UW lock one beat off still ends as OK with a wrong payload. The pilot check also cannot see a slip late in a pilot block or after the last block, so an OK record vouches for its pilot blocks, not for the data after the last one. Such a record is data corruption, and it blocks a release.
- An OQPSK burst whose loops settled half a symbol off can have its UW taken one beat early in the other alignment (correlation 110 to 120 against a threshold of 120), and it ends as LOST at its first pilot block (`test-frame-sync`).
- Two carriers 300 Hz apart give one detection and one record, so one burst is always lost. At 600 Hz both are lost at most phases when they sit on bin centres and at every phase midway between bins, and no counter records the loss (`model-adjacent`). In `test-top-adjacent-bins` one of the two OK records at 600 Hz has about half its bits wrong. Block and model agree.
- With 32 bursts at 4,800 baud whose starts spread over six frames, 192 of 201 model runs give one record per burst (`model-capacity-spread`). In the other runs a carrier is seen in 9 frames, one short of C, and then hidden by its neighbours' preamble lines, so it gets neither a record nor a drop. All 32 are allocated when they start within three frames (`test-top-capacity-close`, `model-capacity-close`).
- Noise alone still gives a scanner peak after learning in about one run of 30 (0.0034 peaks per frame in the 18 frames after learning, `scanner-noise`). A single peak is never confirmed, and no detection has come of it (`false-sync`).
- At Eb/N0 of 20 dB a 4,800-baud burst's lower preamble line, followed by its UW and data spectrum, gave 10 sightings and a second detection in 3 of 10 filler sequences of `model-line-segment`. With free contexts that is a stray record with status NO_UW.
- A 4,800-baud carrier whose first sighting falls in a 2,400-baud segment, or whose segment changes rate by a commit before confirmation, needs 16 sightings and can be lost. A lookback guard above 778 samples can miss the 40 ms catch-up target at the 24-frame confirmation limit.
- `false-sync` allocates no context on noise only, so it does not exercise the UW search.
- The netlist as written misses 64 MHz at the slow corner on 114 endpoints (`synth`): the back's shared multipliers (-2.49 ns, best -1.98 ns in five attempts, since a single registered 25 x 17 multiplier already misses by 0.65 ns), the ring's sample count from `s_axis_tvalid_i` (-2.23 ns), the scanner's window product and bin-pass multipliers (-1.72 ns), the scheduler's token (-0.57 ns), the Es/N0 squarer (-0.30 ns) and the front's request count (-0.11 ns). The tool's estimate of the layout meets the clock with 0.32 ns to spare. Layout has not been run.
- The three frequency-estimate jobs per burst take up to 718 cycles at 4,800 baud and 677 at 2,400, above the pipeline rate of 688 and 672.
- The empty band draws 29.2% of the 32-burst load (`power`). The allocator's tone table (23.2 mW with the rest of the allocator) and the register file (6.5 mW) run on the free-running clock, and the scanner works about half of the time at the noise test's sample rate. The split clock gating in `architecture.rst` (Idle control) was reviewed and is not built yet.
- Power is read from RTL activity mapped onto the netlist before layout. OpenSTA propagates the logic activity without glitches, gated clock nets are given a 0.2 ns transition, and the SRAM macros' read data carry no activity.
- The elaboration check warns of registers on a gated clock that read registers of the same edge (scanner, allocator, scheduler and record unit). These have not been looked into.
- The allocator takes a frame's settings when it handles that frame's marker. That is the snapshot of the frame's tick only at or below the guaranteed scanner rate.
- The record unit's proof is bounded to 24 cycles, not inductive. `test-scheduler` never reaches the one-cycle early-abort window, so that assertion is covered by the proof only.
- In the builds without QPSK or Es/N0 the top-level tests are the modes test at 4,800 baud and the moderate test only (`test-top-no-qpsk-*`, `test-top-no-esn0-*`).
- A pilot check waits for the next symbol beat, so a burst whose pilot block ends in the last job before the input stops stays busy until more samples arrive.
- Planted faults m05 and m30 (reset values in the Es/N0 engine and the carrier estimate) are waived on reasoning about the RTL, not proved. The equivalence proofs of m12 and m16 run outside `make test` (`mutant-proofs`), and the proof of m16 has not been re-run since the allocator's confirmation rule changed.
- The allocator's cover run (`formal-allocator-cover`, outside `make test`) needs a depth of 60 since an allocation takes ten frames with a sighting, and it has not been run to that depth.
- The new top-level tests have not been run in the Verilator build.

The tools are described in `tools/README.rst`.
