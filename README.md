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
- Shared pipeline of 64-sample jobs: DDS mixer, decimate-by-4, RRC matched filter, data-aided frequency and phase estimates, cubic Farrow interpolator, zero-crossing timing loop and decision-directed carrier loop.
- Frame sync with UW search at four rotations (and two half-symbol alignments for OQPSK), Es/N0, pilot checks with slips and loss, and mid-rise 4-bit soft values.
- Records on AXI4-Stream with status OK, LOST, NO_UW or OVERRUN, APB4 registers, counters and a level interrupt.
- Build options for a BPSK-only payload (`CBD_NO_QPSK`) and without the Es/N0 estimator (`CBD_NO_ESN0`).

The specification is in `doc/interface.rst` (ports, registers, record format) and `doc/architecture.rst` (units and arithmetic). The test plan is `doc/verification.rst` and the design review is `doc/design_review.rst`.

## How to run

The test command, which CI runs through `.ci/run`, is:

```
make -j4 lint test elab
```

`lint` runs Verilator and slang on the four shipped builds, `test` runs the unit and top-level tests, the model checks and the planted-fault runs on fixed seeds, and `elab` runs the synthesis tool's elaboration check for latches, loops and undriven or multiply driven nets. Tests listed as known issues run at the end of `make test` and are reported without failing it. `make curves` runs the full BER, acquisition and loop figures on the model (about two minutes). The tools that run each step and their versions are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| top-level records against the model | every word | 15 tests pass, every record matched | `test-top-*` |
| 32 overlapping 4,800-baud bursts at 833 cycles per sample | no overrun, live edge within 40 ms | 32 records, no overrun, worst catch-up 494 samples (6.4 ms) | `test-top-capacity` |
| BER loss at 1e-3, BPSK 4,800 / 2,400 baud | 1.0 dB | 0.14 dB / 0.99 dB | `curves` |
| BER loss at 1e-3, QPSK 4,800 / 2,400 baud | 1.0 dB | 0.37 dB / 0.49 dB | `curves` |
| BER loss at 1e-3, OQPSK 4,800 / 2,400 baud | 1.5 dB | 0.45 dB / 1.52 dB (miss) | `curves` |
| UW lock of BPSK at Eb/N0 6 dB, 4,800 / 2,400 baud | 99% | 99.65% / 99.75% | `curves` |
| false sync on noise only, per scanner frame | 0.1% | 0 of 20,000 frames at each rate | `false-sync` |
| frequency-estimate variance over the Cramér-Rao bound at 6 dB, 4,800 / 2,400 baud | 2 | 1.81 / 1.93 | `curves` |
| tracking phase variance over Bn T / (Es/N0) | 1.5 | 0.96 to 1.16 (BPSK, QPSK), 1.32 / 1.53 (OQPSK, miss at 2,400) | `curves` |
| RTL line and branch coverage of the top-level tests | 90% | 96.5% of lines, 95.6% of branches | `coverage` |
| front stage, cycles per 64-sample job | about 672 | 642 | `test-front` |
| back stage, cycles per loop job, 4,800 / 2,400 baud | about 690 | 650 / 616 (709 / 669 in three estimate jobs) | `test-back-4800`, `test-back-2400` |
| scanner, cycles per frame | 8,192 at 64 cycles per sample | 5,675 to 5,703 (6,562 with a stalled allocator) | `test-scanner-*` |
| allocator ownership proof, 4 contexts | proved | k-induction passes at depth 6 | `formal-allocator` |
| 30 planted faults, drawn once across the units | each killed, proved equivalent or at most two waived | 26 killed, 2 proved equivalent, 2 waived | `mutants`, `mutant-proofs` |

Synthesis, timing, layout, equivalence and power have not been run on the whole design, so no area, clock or power figure is claimed.

## Known issues

- OQPSK at 2,400 baud misses the BER target by 0.02 dB (1.52 dB in `make curves`). A few bursts end as LOST when timing and carrier phase slide together and a pilot block is read one symbol off. Re-aligning a pilot block found one beat early or late, tried on the model, brought the loss to 1.34 dB but is not built.
- OQPSK phase variance at 2,400 baud is 1.53 times the linear-loop figure: the OQPSK phase detector takes Q at the I sampling instant, where Q is in transition, and that self-noise adds to the thermal noise.
- `curves-quick` fails: besides the OQPSK variance, one of its 120 BPSK bursts at 2,400 baud locks on a sidelobe of the UW correlation in the preamble, because its amplitude estimate over 8 symbols came out 1.5 times too high.
- `test-top-capacity-close` gets 31 of 32 records when all 32 bursts start within three frames: the preamble lines of its neighbours hide one carrier before its tenth frame, so it is never confirmed. Block and model agree.
- `test-scanner-noise` fails: noise alone gives an occasional peak after learning (one in 20 to 40 frames), because a floor loaded from a single four-frame sum can start low. No such peak has led to a detection (`false-sync`).
- The three jobs per burst that carry the second half of the frequency-estimate window take up to 709 cycles at 4,800 baud, above the pipeline rate of 688.
- The allocator takes a frame's settings when it handles that frame's marker. That is the snapshot of the frame's tick only at or below the guaranteed scanner rate.
- Two-port RAMs return old data on a read of the address being written only in their flop form. The IHP two-port macros leave that case undefined.
- The elaboration check warns about reads past the end of arrays whose size is not a power of two (tone table, register file). Such a read gives X in simulation and any value in a netlist.
- The front lane's 16 x 16 multiplier missed the 64 MHz clock by 1.6 ns at the slow corner in a synthesis trial of that unit alone.
- The back-pressure case that holds `m_axis` for more than 106 ms (no false overrun) has no test yet.
- Top-level tests run only the default build. The builds without QPSK or Es/N0 are linted and elaborated, and the units that change with them are tested in those builds.
- Planted faults m05 and m30 (reset values in the Es/N0 engine and the carrier loop) are waived on reasoning about the RTL, not proved. The equivalence proofs of m12 and m16 run outside `make test` (`mutant-proofs`, about four minutes).
- Idle power has not been measured.

The tools are described in `tools/README.rst`.
