# Centralia-BDM

Centralia-BDM is a 32-context burst PSK demodulator for the regenerative UHF payload of a LEO data-collection satellite. It scans a 76.8 ksps complex band for carrier tones, assigns each new burst to a context, runs every busy context through one shared, time-multiplexed pipeline with per-context state in SRAM, and sends each burst out as a record of header words and 4-bit soft symbols. It demodulates BPSK, QPSK and OQPSK at 2,400 and 4,800 baud. The RTL is hand-written SystemVerilog for IHP SG13G2 with one 64 MHz clock.

Version 1.0 is not released. Every feature of the requirements is built, and the model gives no record with status OK and a wrong payload at Eb/N0 of 6 dB and above in `curves-short`. What holds the release back is in the known issues: a carrier that stops where no pilot block follows, or a half-symbol jump of an OQPSK signal, still leaves an OK record with noise or wrong data after the event, and the netlist as written misses 64 MHz.

```
 s_axis -> sample ring (8192 x 24) -> band scanner -> peaks -> allocator -> init tokens
                |   ^                                             |
                |   +-- read port: scanner frames, job fetch      | busy, release
                v                                                 v
            scheduler -> jobs -> front -> back -> frame sync -> record unit -> m_axis
            pointers,          DDS mix    MF, Farrow  UW, pilots   record SRAM,
            overrun            dec-by-4   loops       Es/N0, end   header, release
 APB4 -> registers (segments, thresholds, gains, counters, interrupt)
 idle control: a clock gate per unit domain and per register bank
```

## Features

- AXI4-Stream sample input (12-bit I and Q) with a 64-bit sample count, and an 8,192-sample ring in one SRAM macro.
- 256-point FFT band scanner on one radix-2 butterfly with 300 Hz bins, 50% overlap, a four-frame moving sum, a per-bin noise floor with a bounded freeze, peak tests that hold 32 carriers 900 Hz apart, each beside neighbours of up to twice its power, and three-point interpolation.
- Allocator with a 48-entry tone table, confirmation of new tones over several frames, a screen that keeps each confirmed burst's own preamble lines and data spectrum from being detected until the end of the burst, one drop per dropped burst, a four-entry band segment table with shadow and commit, and per-burst settings copied at allocation.
- Shared pipeline of 64-sample jobs: DDS mixer, decimate-by-4, RRC matched filter, data-aided frequency and phase estimates, cubic Farrow interpolator, a timing and carrier phase set once from alternating-sign sums over the preamble, zero-crossing timing loop (first order until UW lock, second order after) and decision-directed carrier loop.
- Frame sync with UW search at four rotations (and two half-symbol alignments for OQPSK) on the beats after the timing set, a magnitude test and a one-beat hold of the best candidate, Es/N0, mid-rise 4-bit soft values, pilot checks that end a burst as LOST on a slip or a loss, and a slip watch that ends a locked burst as LOST when its timing slides more than 3/8 symbol.
- Records on AXI4-Stream with status OK, LOST, NO_UW or OVERRUN, APB4 registers, counters and a level interrupt.
- Clock gating by activity: a gate for each unit domain, opened only while the unit holds or receives work, and a gate for each bank of rarely written flops (per-context scheduler state, DDS words, tone-table entries, register words and counters), with RAM enables only on access.
- Build options for a BPSK-only payload (`CBD_NO_QPSK`) and without the Es/N0 estimator (`CBD_NO_ESN0`).

The specification is in `doc/interface.rst` (ports, registers, record format) and `doc/architecture.rst` (units, arithmetic and clock gating). The test plan is `doc/verification.rst` and the design review is `doc/design_review.rst`.

## How to run

The test command, which CI runs through `.ci/run`, is:

```
make -j$(nproc) coverage formal mutants lint test elab
```

`lint` runs Verilator and slang on the four shipped builds. `test` runs the unit and top-level tests, the model checks, the proofs and the planted-fault runs on fixed seeds. `elab` runs the synthesis tool's elaboration check for latches, loops and undriven or multiply driven nets. `formal` runs every proof and reachability run, and `mutants` plants each of the 30 table rows in a copy and runs its test or the equivalence proof of its row. `coverage` runs every top-level test of the default build in a Verilator build and fails below 90% of RTL lines or branches, and it fails on a cover point of the test plan that is not hit, unless `dv/coverage_unhit.tsv` lists it with its reason (the list is empty now). Tests listed as known issues run at the end of `make test` and are reported without failing it.

Longer runs have targets of their own:

- `make curves` runs the BER, acquisition and loop figures on the model (about 24 CPU minutes), and `make curves-short` the short-payload figures (2,100 bursts per mode, rate and Eb/N0 point, about 20 CPU minutes).
- `make synth` synthesizes the default build with the SRAM macros and times it at the slow corner.
- `make power` simulates the netlist of `make synth` over windows of two top-level tests and reports OpenSTA's power from the dumps. `make power-gate-model` compares the functional clock gate model of those runs with the PDK's.
- `make gatesim` runs two top-level tests on the netlist of `make synth`, without timing annotation.
- `make pnr` synthesizes each unit alone, lays it out at the slow and fast corners and proves the routed netlist equal to the unit's RTL. `make equivalence` runs only the proofs.

The tools that run each step and their versions are listed in `tools/README.rst`.

## Layout

The default build synthesizes to about 246,000 cells, so it is laid out unit by unit from one flow configuration (`syn/pnr/config.mk`) and one set of unit constraints (`syn/cbd_unit.sdc`). Every unit is laid out at full size with its SRAM macros. The largest (back, about 64,000 cells after layout) took under a minute and a half on a lightly loaded machine, and a reduced configuration would not time the real paths. The unit constraints put one clock on `clk_i` and on `free_clk_i`, which `cbd_top` ties together, so the bank and row gates and every register behind them are timed and get a clock tree. The layout summary fails on an unclocked register, an unconstrained endpoint or a clock net that the clock tree step did not build. Fewer contexts shrink the allocator, whose tone and screen tables hold 16 more entries than there are contexts, but hardly change the front (47,800 to 42,300 cells at 16 contexts) or the back (53,900 to 53,700), whose per-context state is in SRAM. The allocator went from 39,200 to 26,800 cells at 16 contexts before the screen table, and was not synthesized at 16 contexts since. Unit ports get 30% of the period as their maximum input and output delay, and separate minimum delays. The reset synchronizer, the two top-level clock gates and the top level as a whole are not laid out.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| clock | 64 MHz | 64 MHz (15.625 ns) in every timing figure below | `synth`, `pnr` |
| top-level records against the model | every word | 53 top-level runs of `make test` pass with every record matched: 42 tests of the default build, 2 of them again with every clock gate forced open and 4 with the bank gates forced open, and 5 in the reduced builds. On the SRAM macro and gate cell models the modes tests and the capacity test passed, on the RTL before the scanner's engine clock was split | `test-top-*`, `test-macros` |
| 32 overlapping 4,800-baud bursts at 833 cycles per sample | no overrun, live edge within 40 ms | 32 records, no overrun, worst catch-up 538 samples (7.0 ms) | `test-top-capacity` |
| 32 overlapping 4,800-baud bursts through the model, starts over six frames (grid) and within two frames on a 900 Hz comb of mixed modes at 15 dB | one record per burst, no drop | 201 of 201 runs each | `model-capacity-spread`, `model-capacity-two-frames` |
| one burst at a time through the model, every mode and rate, 15 and 25 dB, 1,000 runs per case, and 500 with every context ending as NO_UW while its burst is on air | one detection and one record per burst | 12,000 of 12,000 and 6,000 of 6,000 runs | `model-lone-bursts`, `model-lone-bursts-no-uw` |
| carrier 900 Hz from neighbours of twice its power, below, above or both, offset swept over the bin, 15 and 6 dB, 100 trials | a peak in C = 10 frames | at least 11 frames in every trial | `scanner-neighbour` |
| BER loss at 1e-3 (last crossing), BPSK 4,800 / 2,400 baud | 1.0 dB | 0.10 dB / 0.14 dB | `curves` |
| BER loss at 1e-3 (last crossing), QPSK 4,800 / 2,400 baud | 1.0 dB | 0.40 dB / 0.47 dB | `curves` |
| BER loss at 1e-3 (last crossing), OQPSK 4,800 / 2,400 baud | 1.5 dB | 0.39 dB / 0.55 dB, every point above the crossing below 1e-3 | `curves` |
| records with status OK and more than 10% of bits wrong, BER and phase runs | 0 | 0 | `curves` |
| records with status OK and a wrong payload, payloads of 16, 64 and 256 data symbols, 2,100 bursts per mode, rate and point | 0 from 6 dB | 0 at every point from 6 to 10 dB in every mode and rate. Below 6 dB, the block's stated rate: BPSK 0, QPSK 5 and 8 of 2,100 at 4 dB (4,800 / 2,400 baud), OQPSK 2 and 6 of 2,100 at 4 dB, none at 5 dB | `curves-short` |
| UW lock of BPSK at 6 dB at the right place, 4,800 / 2,400 baud | 99% | 100.0% / 100.0% of 2,000, none OK with a wrong payload | `curves` |
| start timing swept over one symbol in sixteenths, half a symbol included, 100 bursts per step, 6 dB | 99% locked right (position, rotation, pairing) | BPSK 100% / 100%, QPSK 100% / 100%, OQPSK 99.88% / 100% at 4,800 / 2,400 baud, timing error at lock 0.13 to 0.17 MF samples rms | `model-timing-sweep` |
| start timing exactly half a symbol off, BPSK and OQPSK at both rates, 12 dB, block against the model | every record OK and right | 8 of 8 records OK, matched and equal to the sent bits, and 20 of 20 further seed names | `test-top-half-symbol`, `test-top-half-symbol-seeds` |
| false sync on noise only, per scanner frame | 0.1% | 0 of 20,000 frames at each rate | `false-sync` |
| frequency-estimate variance over the Cramér-Rao bound at 6 dB, 4,800 / 2,400 baud | 2 | 1.82 / 1.92 | `curves` |
| tracking phase variance over Bn T / (Es/N0), BPSK / QPSK / OQPSK at 4,800 and 2,400 baud | 1.5 | 1.02, 0.99 / 1.13, 0.93 / 1.13, 1.24 | `curves` |
| setup slack at 64 MHz, slow corner, whole block with SRAM macros | 0 | +0.008 ns by the synthesis tool's estimate of the layout, -2.60 ns in the netlist as written (239 endpoints, -118.6 ns in all) | `synth` |
| cells, area and flops, whole block | none set | 246,135 cells, 8.24 mm2 (4.44 mm2 in 15 SRAM macros), 38,006 flops | `synth` |
| layout of the 9 units: routed nets, router DRC | all routed, 0 | every net routed and 0 violations in each unit (288,308 cells, 4.15 mm2 of cells and 4.44 mm2 of macros in all, the allocator 72,489 cells), every unit on the current RTL, and no flop of a unit netlist removed | `pnr` |
| setup and hold slack of the 9 laid-out units, slow and fast corner, every register clocked | 0, no unclocked register or unconstrained endpoint | worst setup +1.04 ns (ring, slow corner), worst hold +0.022 ns (scanner, fast corner), 0 unclocked registers and 0 unconstrained endpoints in each unit | `pnr` |
| routed netlist of each unit equal to its RTL | proved | 9 of 9 proved (the back in about 60 s, the others in about 1 to 35 s) | `pnr`, `equivalence` |
| synthesized netlist, modes test at 4,800 baud | every record word | 3 records (BPSK, QPSK, OQPSK) matched word for word in 936,065 cycles | `gatesim-modes-4800` |
| netlist started from X, control outputs after reset | known in every cycle | known in each of 587,191 cycles after reset, with a write in the first cycle and one QPSK burst whose record matched | `gatesim-x-start` |
| empty band (capacity test, samples 1,024 to 2,943) over the 32-burst load (256 samples with 32 contexts busy), nominal sample rate, typical corner, netlist activity | 20% | 11.1% (1.77 of 15.96 mW), and 27.2% (4.35 mW) at about 64 cycles per sample in the noise test, a stress case not held to the limit | `power` |
| pipeline domains enabled with no context busy, noise test | 0 | 0 cycles (scanner frame control and engine open about 55% of the cycles at the test's sample rate) | `test-top-noise` |
| RTL lines and branches over the top-level tests | 90% each, every cover point hit | 99.1% of lines and 97.0% of branches over the 41 top-level tests of the default build, 114 points excluded with reasons and 92 that Verilator does not count left out, 40 of 40 cover points hit | `coverage` |
| scheduler proofs, 4 and 2 contexts | proved | tokens and grant bound by k-induction (depth 4), abort point and start samples by k-induction (depth 2) | `formal-scheduler` |
| record unit proof, 4 contexts | proved | order, whole records, release and no loss, bounded to 24 cycles | `formal-record` |
| allocator ownership proof, 4 contexts | proved | k-induction passes at depth 6 | `formal-allocator` |
| allocator reachability, 4 contexts | each cover reached | expiry at step 13, allocation at 52, release at 55 of depth 60, with the settings held | `formal-allocator-cover` |
| 30 planted faults, drawn once across the units | each killed, proved equivalent or at most two waived | 26 killed, m12 and m16 proved equivalent (about 3 and 14 minutes), m05 and m30 waived | `mutants` |
| front stage, cycles per 64-sample job | about 672 | 642 | `test-front` |
| back stage, cycles per loop job, 4,800 / 2,400 baud | 688 / 640 | 679 / 631, 681 / 633 before the timing set, 715 / 669 in a job that closes a timing window and 718 / 677 in the three frequency-estimate jobs | `test-back-4800`, `test-back-2400` |
| frame sync, cycles per symbol step | about 78 (a 631-cycle job of 8 steps) | jobs of four symbols take 34 cycles on average and 119 at most | `test-frame-sync` |
| scanner, cycles per frame | 8,192 at 64 cycles per sample with up to 4 demodulating contexts | 5,689 to 5,764 (6,557 with a stalled allocator) | `test-scanner-*` |

## Known issues

- Below 6 dB, short payloads still leave records with status OK and a wrong payload: in `curves-short` QPSK 5 and 8 of 2,100 bursts at 4 dB (4,800 / 2,400 baud) and OQPSK 2 and 6, none at 5 dB, and none in BPSK. They are carrier slips, locks in the wrong OQPSK pairing and error runs after lock that no pilot block follows and the slip watch does not see. That rate is the block's stated limit below 6 dB.
- A carrier that stops after the last pilot block, or anywhere in a payload of 256 data symbols or fewer, leaves an OK record whose soft values after the stop are noise. The timing wanders once the signal is gone and the slip watch ends such a burst as LOST only after tau has moved past its bound, a median of about 400 symbols after the stop at 4 dB in a simulation of the loop and later at higher Eb/N0 (U3 in `doc/design_review.rst`). A test on the window amplitude after lock would catch it and is not built. This is data corruption and holds back the release.
- A jump of the received OQPSK signal by half a symbol leaves the loops on the other pairing without moving tau, so neither the slip watch nor a later UW test sees it, and a burst with a payload of 64 data symbols ends as OK with 50 and 63 of its 128 bits wrong (`model-decode-oqpsk-timing-step`, a known issue, at 4,800 and 2,400 baud). Only a pilot block after the jump ends such a burst. This also holds back the release.
- Rule 1 of the pilot check (the off-grid and other-alignment correlations) caught no failure on the new acquisition: a trial model without it gave the same OQPSK BER runs of `curves`. It is still in the block, with the pilot threshold of `SYNC_THR` that only it uses, because removing it changes the register map. The trial of the hold, the OQPSK alignment 1 and the slip watch showed that each still catches records with a wrong payload at 4 dB and 5 dB, so those stay.
- A UW setting that starts with the last preamble symbol matches in full one beat early and is taken there, so `decode-uw-one-beat-early-bpsk-4800` of `model-decode` ends as LOST at its first pilot block. The preamble tail test that turned this lock away is gone, so with a payload of 256 data symbols or fewer such a setting would give an OK record one symbol off.
- The capacity tests (`test-top-capacity`, `-capacity-close`, `-capacity-open`, `-capacity-two-frames`) and `test-top-shoulder-neighbour` check records against the model but not their payload, and only the last two check status, for OVERRUN alone. Their carriers overlap, so their locked records hold wrong payloads, and 22 of the 32 records of `test-top-capacity-two-frames` are NO_UW.
- Two carriers 300 Hz apart give one detection and one record, so one burst is always lost. At 600 Hz both are lost at most phases when they sit on bin centres and at every phase midway between bins, and no counter records the loss (`model-adjacent`). In `test-top-adjacent-bins` one of the two OK records at 600 Hz has about half its bits wrong. Block and model agree.
- With 32 bursts a carrier seen in nine frames can be hidden by a neighbour's preamble line and get neither a record nor a drop, and after a burst's entry has aged out the overlapping data spectra of several neighbours can sum to more than its own S and give it a second record. `model-capacity-close` with 400 further seeds passes 401, 400 and 397 of 401 runs in the grid at starts within 2, 4 and 6 frames, and 401, 401 and 400 of 401 in the comb, with 3 runs of the 2,406 losing a burst and 3 giving a burst two records (`doc/architecture.rst`, Allocator).
- The screen of a confirmed burst (`doc/architecture.rst`, Allocator) has limits. A burst that starts within 11/16 of a confirmed burst's symbol rate of its tone with less than about a quarter of its power is not detected while the screen lasts, and no counter shows it. That also covers a 2,400-baud burst 3,240 Hz to 3,300 Hz from a 4,800-baud one, partly outside that burst's band. A carrier below about a third of a confirmed neighbour's power that starts well after the neighbour's confirmation loses the rise and fall frames of its four-frame sum to the screen and can miss C. The design reviews showed this on their own stand-in models (K3 and K18 in `doc/design_review.rst`), and no make target measures it. The end frame comes from the segment's payload length, so a burst longer than that is unscreened after it, and with more than 48 screens due at once a later confirmation loads none.
- A burst on another burst's preamble line that starts after the line's own entry takes that entry's first sighting and start estimate, up to about 90 symbols before its carrier, and its record is then likely NO_UW. In `model-busy-line` (a known issue) 5 of 5,008 runs fail, all OQPSK 2,400-baud bursts B starting 6 or 8 frames into A's line: A's data spectrum keeps B's bin near a passing bin from A's start, so B's floor thaws at the freeze limit of 48 frames and B sinks into it before its sightings reach C.
- Noise alone still gives a scanner peak after learning in about one run of 30 (0.0034 peaks per frame in the 18 frames after learning, `scanner-noise`). A single peak is never confirmed, and no detection has come of it (`false-sync`).
- A 4,800-baud carrier whose first sighting falls in a 2,400-baud segment, or whose segment changes rate by a commit before confirmation, needs 16 sightings and can be lost. A lookback guard above 778 samples can miss the 40 ms catch-up target at the 24-frame confirmation limit.
- `false-sync` allocates no context on noise only, so it does not exercise the UW search.
- The netlist as written misses 64 MHz at the slow corner on 239 endpoints (`synth`): the scanner's bin-pass and FFT products (-2.60 ns on 108, two attempts, and -1.89 ns on 68 in the previous run), the back's shared multipliers (-2.01 ns on 71; best -1.98 ns in five earlier attempts, since a single registered 25 x 17 multiplier already misses by 0.65 ns), the allocator's start sample after the 48-way entry selection (-0.38 ns on 59, with the screen table, against -0.99 ns on 64 before it) and the frame sync's Es/N0 square (-0.09 ns on 1). These figures move by up to 2 ns between runs in units that did not change, and the scheduler's borrow from the ring count (-0.85 ns on 8 in the previous run) meets the clock in this one. The tool's estimate of the layout meets the clock, by 0.008 ns, and every unit met it after layout at both corners (`pnr`).
- The routed units are proved equal to their RTL with the rule on several clocks off, because every bank gate counts as a clock of its own to the checker.
- Each unit is laid out and timed alone against a budget of 30% of the period on each port, so a path through two units is timed whole only in `synth`, and wires between units are not timed. `make pnr` does not check the power grid (a check by hand found every shape connected), IR drop is not analysed, and the flow stops at the routed netlist, with no GDS merge, DRC or LVS in KLayout. The SRAM Liberty files of the fast corner are characterized at -55 C, the cells at -40 C.
- The frame sync and the scanner are synthesized for layout in the synthesis tool's provable mode. For the frame sync it costs about 16% in cells and 3.4 ns of setup slack at the slow corner, and a build without it has not been tried since the store fix. The scanner is smaller and faster in that mode. The mode does not guarantee a proof after a change of the RTL. The proofs match registers freely and compare the SRAM macros at their pins.
- The three frequency-estimate jobs per burst take up to 718 cycles at 4,800 baud and 677 at 2,400, above the pipeline rate of 688 and 672, and a job that closes a timing window before the set takes 715 at 4,800 baud (at most about six per burst). `test-top-capacity` still meets its catch-up target.
- At about 64 cycles per sample, thirteen times the nominal sample rate, the empty band draws 27.2% of the 32-burst load (4.35 mW, `power`), with the scanner at 2.84 mW of it. The requirement is held at the nominal rate, where it is met, so this is reported as a stress figure. The gating that could still lower it (the scanner's FFT registers by phase, the bin pass's replay stores and the ring's flops on the free clock) is not built.
- Power is read from a zero-delay simulation of the netlist before layout, so glitches are missing, there are no parasitics, and the clock pins are given a 0.2 ns transition in place of a clock tree. The power runs dump with a functional model of the clock-gate cell, which `power-gate-model` matched pin for pin with the PDK's model over 21,530 cycles in which the scanner engine works, but in that window only 11 of the 702 gates pass a clock edge, so the pipeline gates are compared only while closed. The noise test's check of the closed domains is not run on the netlist.
- The elaboration check warns of registers on a gated clock that read registers of the same edge. Every register it names is a term of a clock enable, which the gate latches while the clock is low, but the warnings have not been examined one by one. In each of the four builds the check also reports that its search for races at clocks, gates and asynchronous controls ran out of work, so that search is unfinished. `elab` fails only on latches, loops and undriven or multiply driven nets, and the unfinished search does not fail it.
- Flop RAM rows are gated only in arrays of 4,096 bits or less, and the bank hold checks are compiled only in the runs with the gates forced open (`test-top-banks-open-*`). The proofs use a clock gate that passes every edge, so they cover the hold multiplexers but not the gate enables. The cover points of the gating in `cbd_top` are counted only in the coverage build.
- The model does not skip late frames, so `test-top-late-frames` checks the late-frame count against a bound and the new learning period through `STATUS`, and then stops and starts the scanner on both sides before its burst. That burst is therefore detected on a floor learnt after the restart, not on the floor the block learnt by itself after the late frames, which no test compares with the model.
- The allocator takes a frame's settings when it handles that frame's marker. That is the snapshot of the frame's tick only at or below the guaranteed scanner rate.
- The record unit's proof is bounded to 24 cycles, not inductive. `test-scheduler` never reaches the one-cycle early-abort window, so that assertion is covered by the proof only. The allocator's cover run holds its settings fixed and places peaks on three tones.
- In the builds without QPSK or Es/N0 the top-level tests are the modes test at 4,800 baud and the moderate test only, with the UW limit test also in the build without QPSK (`test-top-no-qpsk-*`, `test-top-no-esn0-*`).
- A pilot check waits for the next symbol beat, so a burst whose pilot block ends in the last job before the input stops stays busy until more samples arrive.
- Planted faults m05 and m30 (reset values in the Es/N0 engine and the carrier estimate) are waived on reasoning about the RTL, not proved.
- The gate-level runs have no timing annotation and no clock tree. The RTL modules' own assertions are not in the netlist, only two top-level tests run on it, and the reduced builds are not synthesized (`gatesim`).
- The branches of `cbd_regs` (85.7%) and `cbd_ram_row` (50%) are below 90% each, because the hold arms of gated register banks run only when a gate passes an edge without a write, as in the runs with the gates forced open, which are not in the coverage set. Verilator gives no counter to 92 RTL points (blocks left by a return, and functions of continuous assignments counted only at start-up). The summary leaves them out and `build/coverage/unmeasured.tsv` lists them. `test-top-random-start` and the runs with the gates forced open are not part of the coverage runs. `.ci/run` of commit 2a239ed took 3,921 s (65 minutes) on a clean clone with an empty HOME, held to two cores of the 8-core machine, with 114 targets passed and 2 known issues failing. That is above the aim of 60 minutes and below the limit of 120.
- A coverage run counts as passed with fewer than 200 assertion errors, because the coverage build lets the testbench reach its PASSED line after an assertion fails. In that build the valid and ready hold checks fire a few times around the resets of `test-top-reset-traffic` (4) and `test-top-reset-overrun` (10), where the simulator reports none. Verilator tests `disable iff` only at the edges of the assertion's own clock, and a gated domain has no edge while it is in reset, so an attempt begun at the domain's last edge before the reset is judged at its first edge after it. IEEE 1800 (16.12) disables such an attempt, because the reset was asserted during it. A module of a latch clock gate, one flop with an asynchronous reset and `v |=> v` shows this in Verilator 5.052 and not in the simulator. The same tests in `make test` fail on any assertion.
- The top-level tests on the PDK's SRAM macro and clock-gate cell models (`test-top-macros-modes-4800`, `-modes-2400` and `-capacity`) run as `make test-macros`, outside `make test` and CI. They read a copy of the PDK cell models without specify blocks, because the cell's zero-delay module paths made them slow even with the simulator's option that drops specify blocks. All three passed, with the same record digests as the RTL runs, in 12, 20 and 105 minutes on a loaded machine, but on the RTL before the scanner's engine clock was split. The gate-level runs (`gatesim`) still read the PDK models as shipped.

The tools are described in `tools/README.rst`.
