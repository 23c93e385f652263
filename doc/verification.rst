Verification plan
=================

The block is checked against one bit-exact, fixed-point C reference model that is written from ``interface.rst`` and ``architecture.rst`` by engineers who do not read the RTL. The SystemVerilog testbench feeds the same samples and register writes to the DUT and to the model over DPI and compares every record word for word. A C channel generator makes the input. Where the RTL and the model disagree, the specification decides which one is fixed.

Unit testbenches exist only for the hardest units (scanner, back stage) and for units whose corner cases are hard to reach from the ports (allocator, scheduler, registers, record unit). Everything else is checked at the top level.

Reference model
---------------

The model (``dv/model``) is transaction-level. It takes the sample stream and the register writes, and gives the records and the counters. Two inputs depend on cycle timing and come from the testbench with a stamp, the number of samples accepted before the cycle in question:

- every APB write, with a flag for a write in the cycle of a frame tick;
- every record release (the cycle the record's last word is accepted).

With those, the choice of context, every header field except catch-up samples, and every soft value are fixed by the sample stream. Catch-up samples depend on the scheduling of the whole pipeline and are checked against a bound. Late frames are not modelled. The tests that provoke them check the status and counters directly.

Which context overruns, and after how many jobs, depends on the cycle timing, so the model runs every burst to its end. For each busy context it keeps the OVERRUN record that an abort after each of its jobs would give. The testbench counts the jobs with data that pass the front for each context. When the block sends an OVERRUN record, it must equal, in every word but catch-up samples, the model's record after as many jobs as passed the front before the context's first abort or void job, and the abort point of the next job n (``S0 + 64 n + 8192 - 64``) must lie at or below the sample count when that abort or void job passed the front. The netlist runs cannot see the front, so there the fewest jobs that give the record and the sample count at its last word are taken. The model then ends the context as OVERRUN, which counts the record in ``CNT_REC_OVR`` and the overrun interrupt at its release, and its own record of the burst is dropped. The other records are matched as usual.

The demodulation chain of one context (``cbd_model_demod.c``) has an interface of its own. The curve runs and the back-end unit testbench use it without the scanner and the allocator.

Channel generator
-----------------

The generator (``dv/channel``) makes the complex stream at 76.8 ksps, quantized to 12 bits with rounding and saturation, as the sum of AWGN, any number of bursts and any number of CW tones. Bursts follow the customer's waveform (128 carrier symbols, 32 alternating, 32 UW, the payload with a 16-symbol pilot block after every 256 data symbols, RRC with roll-off 0.35 truncated to 8 symbols on each side).

- Symbol s of a burst is centred at ``start + timing offset + s * sps * (1 + ppm * 1e-6)`` samples. OQPSK Q is half a symbol later.
- The carrier phase is ``phi0 + 2 pi (f0 t + r t^2 / 2)`` plus any phase steps, with t from the centre of symbol 0. Phase steps and a stop symbol act from the first sample at or after that symbol's centre.
- With noise sigma (complex rms in LSB), a burst's amplitude is ``sigma * sqrt(Es/N0 / sps)``, so unit symbols have mean power A^2.
- Seeds are names, hashed with FNV-1a. Noise and payload bits come from separate streams, so adding a burst does not change the noise.

Its self-test (``make chan-selftest``) recovers every symbol of noise-free bursts of each mode and rate with a matched filter of its own, and checks powers, Es/N0, the OQPSK offset, CW tones and the quantizer.

Curve runs
----------

The curve runs (``dv/curves``) put one burst at a time through the model's scanner, allocator and demodulation chain. Every burst has a random offset within +-14 kHz, a frequency ramp of 100 Hz/s of either sign, random symbol timing and a random carrier phase, drawn from a seed named after the run, mode, rate, Eb/N0 and burst number. A run is split into jobs of up to 100 bursts that run as separate processes, and their outputs are merged in a fixed order, so the figures do not depend on the number of processes.

We compare every record with the transmitted symbols and the channel's truth. A burst fails when it is not detected, when it ends as NO_UW or LOST, when its timestamp is a symbol or more from the truth, or when a 32-symbol window of its payload has more than a quarter of its bits wrong. Such a window is matched against every sign and shift of each arm by up to three symbols (half-symbol steps for OQPSK), and the mapping that leaves at most one bit in eight wrong explains the error run. Each failed burst is put in the class of its first failure, except that a burst that ends as LOST goes under ``pilot-loss`` with that first failure as its cause:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Record and truth
   * - ``not-detected``
     - no context allocated within 64 scanner frames
   * - ``missed-lock``
     - status NO_UW
   * - ``wrong-position``
     - timestamp a symbol or more from the truth, or payload shifted by whole symbols from its first symbols
   * - ``wrong-rotation``
     - payload rotated, inverted or paired in the wrong OQPSK alignment from its first symbols
   * - ``timestamp-error``
     - payload right but timestamp a quarter symbol or more off (acquisition run only)
   * - ``timing-slip``
     - errors start later and are explained by a shift, with any rotation that goes with it
   * - ``carrier-slip``
     - errors start later and are explained by a rotation alone
   * - ``pilot-loss``
     - status LOST, with the error run before the loss as its cause where there is one
   * - ``unexplained``
     - an error run that no mapping explains

A record with status OK has a wrong payload when its burst falls in one of the classes ``wrong-position``, ``wrong-rotation``, ``timing-slip``, ``carrier-slip`` or ``unexplained``, or when more than 10% of its bits are wrong and a binomial count at the theoretical BER, taken at Eb/N0 less the mode's BER limit, would reach that many with a chance below 1e-6. Short payloads need the second rule because an error run inside one 32-symbol window can stay below a quarter of its bits. No such record is allowed.

The report lists every failed burst with its seed name, the first symbol in error, the mapping (for example ``I=-TQ[n+1]``, the record's I of data symbol n is the inverted Q sent one symbol later) and the record's status, symbol count, timestamp error, rotation, alignment and slips.

Tests
-----

Each test is a make target in ``make test`` unless it is marked as a longer run. A test that fails because the block or the model is known to be wrong stays in the suite as a known issue: it runs with ``make test`` but does not fail it.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Target
     - Checks
     - Cover points and targets
   * - ``chan-selftest``
     - channel generator against its own matched filter and power estimates
     - every mode and rate, CW, stop symbol, phase step
   * - ``test-sram``, ``test-sram-macros``
     - RAM wrappers: read latency, hold, read during write, random start state, PDK macro models
     - every macro shape
   * - ``model-test``, ``model-test-interp``, ``model-test-coarse``
     - model self-checks: FFT against a float DFT, tones, noise only, 32 carriers on and between bins, a 33rd burst, release rule, strongest-sighting rule, scanner restart, registers
     - interpolation within 0.125 bin over a whole bin, coarse words within the estimator's range
   * - ``model-decode``, ``model-decode-oqpsk-timing``, ``model-decode-oqpsk-half-symbol``, ``model-decode-oqpsk-timing-step`` (known issue)
     - model decodes one high-SNR burst of every mode and rate to the transmitted bits, NO_UW, LOST, phase steps ending as LOST at the next pilot block (one inside the block), a UW of the settings that matches in full one beat early and is taken there, so that its first pilot block ends it as LOST, OQPSK at awkward timing, a clean OQPSK burst of 64 data symbols, two ``curves-short`` OQPSK bursts whose loops slide after lock and must end as LOST before their last data symbol, two more whose largest slip-watch deviation lies within a tenth of the bound (a BPSK burst 5.2% below it that must end as OK, and an OQPSK burst 4 tau units over it that must end as LOST on the beat where the deviation, recomputed from the symbol beats, first exceeds the bound), and OQPSK bursts of 64 data symbols whose signal jumps half a symbol ahead after lock and must end as LOST
     - status, symbols, header words, timestamp within a quarter symbol, frequency within 3 sigma of an estimator at twice the bound
   * - ``false-sync``
     - noise only through the whole model, 20,000 frames per rate
     - false sync at most 0.1% of frames
   * - ``model-capacity-close``
     - 32 bursts at 4,800 baud starting within three frames through the whole model, on the seed of ``test-top-capacity-close`` and 20 more
     - one record per burst, no drop, no stray record
   * - ``model-capacity-spread``
     - the same run with the starts spread over six frames, on the seed of ``test-top-capacity`` and 200 more
     - one record per burst, no drop, no stray record
   * - ``model-capacity-two-frames``
     - 32 bursts at 4,800 baud 900 Hz apart from -13,842.4 Hz in four segments of 7,650 Hz (BPSK, QPSK, OQPSK and BPSK with payloads of 4, 2, 3 and 1 to 4 symbols), the first symbols between samples 650 and 906, 15 dB, no guard, on 201 seeds
     - one record per burst, no drop, no stray record
   * - ``model-adjacent``
     - two bursts starting together at both rates, 300 Hz apart at 8 phases, 600 Hz apart bin-centred at 12 phases and 75 Hz and 150 Hz off the bin centre at 4 phases each
     - the outcomes stated in ``interface.rst``
   * - ``model-line-segment``
     - a 2,400-baud burst 1,000 Hz above a 4,800-baud segment, with free contexts and with all 32 busy, 10 seeds each
     - one record on the carrier, or exactly one detection and one drop more than without the burst
   * - ``model-lone-bursts``
     - one burst at a time through the whole model at a random frequency within 13 kHz of the band centre, with random start, timing and phase and a payload of 256 symbols, in four segments of its own mode and rate from -14.5 kHz to 14.5 kHz, every mode at 4,800 and 2,400 baud at Eb/N0 of 15 dB and 25 dB, 1,000 runs per case (about 60 CPU seconds)
     - exactly one detection and one record within 450 Hz of the carrier per burst, no drop. Every run passes, and so do the 48,000 runs with ``LONE_BURST_RUNS=4000``. Without the screen of ``architecture.rst`` (Allocator) 51 of the 6,000 runs at 4,800 baud gave a second detection
   * - ``model-lone-bursts-no-uw``
     - the same bursts, 500 runs per case, with a ``UW`` setting that the bursts do not carry, so that every context ends as NO_UW at the UW limit while its burst is still on air (about 50 CPU seconds)
     - exactly one detection and one record within 450 Hz of the carrier per burst, no drop. Every run passes. Without the screen 22 of the 3,000 runs at 4,800 baud gave a second detection, and with a screen that ended at the release 3 of 6,000
   * - ``model-busy-line`` (known issue)
     - a burst A of 16 data symbols at 12 dB and a burst B of 64 on A's upper or lower preamble line (A's tone plus or minus Rs/2, within 0.2 bin), B starting from six frames before A's line to eight frames after its start in steps of two, B at 0, 6 and 10 dB above A and 6 dB below, two segments split midway, every mode at both rates, 12 seeds per step and line (192 runs per case), and the case of R11 in ``design_review.rst`` on 400 noise seeds (about 25 CPU seconds)
     - each burst one detection and one record by its frequency, no other record, no drop, no context busy at the end, B 6 dB below A at most one record. The bursts lie in each other's band, so status and payload are reported and not checked. 5 of 5,008 runs fail, all OQPSK at 2,400 baud with B starting late: B's bin has been near a passing bin since A's start, so its floor thaws at the freeze limit and B sinks into it (README). Without the screen 101 runs failed
   * - ``scanner-neighbour``
     - a carrier at Eb/N0 of 6 dB starting at L = 16, 900 Hz and 1,200 Hz from a tone 10 dB and 20 dB stronger that was on through learning (10 trials each), and the carrier segment of a BPSK burst starting at L = 16 together with QPSK carrier segments of twice its power 900 Hz below, above or on both sides, all at the same offset from their bin centres, swept from -0.5 to 0.5 bin in steps of 0.05 bin and at 0.14 bin either way, at Eb/N0 of 15 dB and 6 dB (100 trials each), and two tones 20 dB above that carrier level at bins 39.55 and 46.45 from L = 16 (40 trials of 196 frames)
     - a peak in at least C = 10 frames in every trial. The fewest are 13, 13 and 15 frames beside the tones and 11 beside the neighbours of twice the power. No peak at bins 41 to 45 between the two tones
   * - ``curves`` (longer run)
     - BER from 5 dB to 9 dB (9.5 dB for OQPSK) in 0.25 dB steps over 400 bursts per point in the region of the target and 100 elsewhere, UW lock on 2,000 bursts per rate, frequency error and phase variance on the model against SciPy's theory, every failed burst classified
     - loss at 1e-3, read where the curve falls through 1e-3 for the last time, within 1.0 dB (1.5 dB OQPSK) of theory, every point above theory plus that limit below 1e-3, at least 200 bursts per point from 1 dB below the theoretical 1e-3 point to 1 dB above the limit, no record with status OK and more than 10% of its bits wrong, UW lock of BPSK at 6 dB at the right place (timestamp within a quarter symbol, payload the right way round) in 99% of bursts, frequency variance within 2 times the bound, phase variance within 1.5 times the linear loop
   * - ``curves-short`` (longer run)
     - every mode and rate with payloads of 16, 64 and 256 data symbols (no pilot block), Eb/N0 4 dB to 10 dB in 1 dB steps, 700 bursts per payload and point (2,100 per point), every failed burst classified
     - no record with status OK and a wrong payload at any point from 6 dB, with at least 2,000 bursts there; below 6 dB the count per mode, rate and point is reported as the block's stated rate
   * - ``model-timing-sweep``
     - the start timing swept over one symbol in steps of 1/16 symbol, half a symbol included, 100 bursts per step in every mode and at both rates at Eb/N0 of 6 dB, with a fixed coarse error and random phase, offset and ramp (about 40 CPU seconds)
     - at least 99% of the bursts of each mode and rate locked at the right position, rotation and pairing; the timing error at lock is reported as mean and rms
   * - ``curves-quick``
     - the same runs on 80 bursts per point from 6 dB to 8.5 dB (9 dB for OQPSK) in 0.5 dB steps, 1,000 acquisition bursts per rate
     - the targets of ``curves`` except the bursts per point
   * - ``test-ring-*``
     - reset, back-to-back input, lookback straddling the wrap, reads raised in the write cycle of their own sample, two clients, lapped flag, count steps at 2^16 and 2^17 samples with lapped reads, random traffic, macro build
     - both clients waiting
   * - ``test-scanner-*``, ``test-divider``
     - tones on and between bins, learning, silence, floor freeze, late frames, several tones, divider against integer division
     - late frame at the tick edge
   * - ``test-scanner-noise``
     - noise only gives no peak in the 18 frames after learning, on the seed of the run
     - about one seed in 30 gives a peak (``make scanner-noise``)
   * - ``test-scanner-model``
     - FFT output, power, moving sums, floor, hot count, tests and tones bin by bin against the model
     - single tones, band edge, noise, adjacent-bin tones, 32 carriers, modulated 4,800-baud burst, steady CW, settings changed at ticks, and a carrier 0.12 bin from its bin centre with a neighbour of twice its power 900 Hz below it, with its mirror above, each of which must be a peak in at least 14 of its 18 full-sum frames
   * - ``test-allocator``
     - 33rd burst, preamble lines, a burst on a busy context's line, 32 carriers, allocation enable mid-carrier, out of band, segment commit, release rule, expiry, full table, start clamp, and the screen: reach at R and R + 1 at both rates, ``4 S`` at and one below S, S at the top of its range, a screened peak that would have merged, confirmed or started an entry and instead keeps the merge's entry from ageing with no sighting, a confirmation followed by a weak peak in the same frame, E at E and E + 1 with zero to two pilot blocks, a screen outliving its context's release and its entry, TRACKED entries kept through six frames without a sighting and freed after seven, DROPPED ones freed after three, a steady confirmed tone never allocated again, DROPPED and IGNORED confirmations, an out-of-band confirmation with the first sighting's rate and the longest payload, a tone first seen while allocation is disabled that loads its screen at its C-th sighting, allocation enabled while such a tone is on air, 48 screens in use and a confirmation that then loads none, overlapping screens, mixed rates, a commit before confirmation, 48 steady ignored tones that stop before a burst on a former tone, and the random run
     - every tone state and transition, each screen boundary
   * - ``formal-allocator``
     - ownership proof on a 4-context build by k-induction (depth 6)
     - one owner per context, tracked contexts busy, detections equal records plus drops plus busy
   * - ``formal-scheduler``
     - scheduler proofs by k-induction: tokens and grant bound on 4 contexts (depth 4), abort point and start samples on 2 contexts (depth 2)
     - see the proofs below
   * - ``formal-record``
     - record unit, bounded proof to 24 cycles with finishes on 4 contexts
     - see the proofs below
   * - ``test-regs``
     - every register, reset values, PSLVERR cases, W1C, counters and saturation, shadow and commit, tick snapshot, first cycle after reset, C header
     - every PSLVERR case, build without QPSK, every bank gate open with the hold checks
   * - ``test-scheduler``
     - one token in flight, round-robin, token order, issue stage, lapped fetch at an accelerated rate, catch-up, clock gating, a backlogged burst whose finishing pulse comes with its last retire and gets no job after it, the proof properties as assertions
     - void job, abort
   * - ``test-front``, ``test-front-macros``, ``test-front-model``
     - DDS, mixer and decimator against the spec's formulas and bit for bit against the model, frequency update at the job boundary, init clearing state
     - random words, void job, full scale
   * - ``test-back-*``, ``test-back-model``
     - back stage against a behavioural model and symbol for symbol against the C model (the timed flag included), frequency estimate against the truth, OQPSK half-symbol lock, timing stress, timing acquisition (a window of carrier only that leaves the timing unset, starts 0.45 and 0.5 symbols off either way, the carrier a quarter turn off from the preamble on in QPSK and OQPSK, a set from the second window that restores nu from the first close, windows partly preamble on either side of the thresholds, the steps of the job after the set)
     - every mode and rate, offsets and ramp, timing and rate offset, phase 0 to 360 degrees, OQPSK at 45 degrees, phase step
   * - ``test-frame-sync``
     - UW at four rotations and two OQPSK alignments, NO_UW, LOST by each pilot rule (a block one beat off either way, a half-symbol signal jump that leaves tau in place, a turned block between the thresholds), payload 257, a void job before the check, OK, Es/N0, retire before finish, one finish, a carrier in place of the preamble that locks on the UW, a void job while a UW candidate is held, a candidate taken at the limit, OQPSK candidates replaced across a job boundary and a job token, an equal c on the next symbol, one replacement at the limit, a payload of 1 with its Es/N0, the slip watch (slides of 98,305 either way ending the burst on their beat, slides of exactly 98,304 that do not, a slide on a trigger beat and inside a pilot block, a passed check that takes a new reference and a slide after it, the beat that takes the UW with tau wrapping past 2^32, a payload of 1 whose only beat is far off in tau, and a half-symbol slip of the loops), and a ``UW_LIMIT`` below the loop start L0 (0, L0 - 2 and L0 - 1 at both rates in every mode of the build), which ends the burst as NO_UW with no symbols on the first symbol beat although a UW follows
     - every status
   * - ``test-record``
     - header and soft packing, tlast, back-pressure, completion order, two finishes
     - BPSK and QPSK packing
   * - ``test-top-*``
     - top level against the model: each mode and rate, moderate Eb/N0 with offsets, LOST, NO_UW, back-pressure, registers, reset in traffic, register writes in flight, long burst, drops, noise with bursts, 32 bursts at the nominal rate
     - records word for word, counters and invariants at quiescence, catch-up within 3,072 samples at the nominal rate, every control output known in every cycle out of reset
   * - ``test-top-drop``
     - 33 carriers at 2,400 baud, the last confirmed with every context owned, at 416 cycles per sample from the first burst on
     - one drop and the drop interrupt, 33 detections, no record of the dropped carrier although it is still seen after the first release
   * - ``test-top-adjacent-bins``
     - two BPSK bursts 300 Hz apart, then two 600 Hz apart, each pair starting within one 128-sample hop
     - records word for word, detections equal records plus drops for each pair, outcome reported (one detection at 300 Hz, two at 600 Hz with the seed of ``make test``)
   * - ``test-top-ring-wrap``
     - a BPSK burst at 4,800 baud confirmed in frame 62 and a QPSK burst at 2,400 baud in frame 126, whose ticks write samples 8,191 and 16,383, with start samples before the wrap
     - frame and start of each allocation from the model's init tokens, payload equal to the transmitted bits
   * - ``test-top-band-edge``
     - six rounds of two bursts at -14 kHz and +14 kHz with a 100 Hz/s ramp outward, segments rewritten and committed between rounds
     - every mode at both rates on each edge, payload equal to the transmitted bits
   * - ``test-top-stop-early``
     - carriers that stop at symbol 112 (carrier part, QPSK at 2,400 baud), 144 (alternating part, BPSK at 4,800), 168 (8 UW symbols, OQPSK at 4,800) and 189 (29 UW symbols, BPSK at 2,400)
     - NO_UW with 8 words and no timestamp or Es/N0 for the first three, LOST with 256 symbols at the first pilot block for the last
   * - ``test-top-stall-ring``
     - 32 short bursts finish while the record sink is stalled for more than 22,000 samples, two more carriers arrive, then the sink resumes and a new burst follows
     - every context owned and a record pending during the stall, no OVERRUN, two drops and the drop interrupt, records whole and in finish order, payload equal to the transmitted bits, allocation after the stall
   * - ``test-top-reset-idle``
     - resets of an idle block with changed registers and the interrupt raised: two cycles long, and a pulse of a quarter cycle between two rising edges
     - ports quiet in reset, every register at its reset value, a write set up in the first cycle after reset and sample 0 accepted in that cycle, records after the last reset
   * - ``test-top-reset-traffic``
     - one burst of each mode at 4,800 baud per round and three resets in traffic: while a record word is held on a stalled sink and a ``GUARD`` write is in its access phase, while three bursts are between preamble and UW, and a pulse of a quarter cycle between two rising edges while a record is sent under back-pressure
     - the cut write not completed and ``GUARD`` at its reset value, a write set up in the first cycle after each reset (``GUARD``, ``CTRL``, which every later record needs, and ``IRQ_MASK``) and sample 0 accepted in that cycle, records after each reset word for word
   * - ``test-top-x-start``
     - every flop and RAM starts unknown (the simulator's four-state default), one reset over the first five rising edges, a write set up in the first cycle after it, then one QPSK burst to its record
     - every control output known in every cycle after reset, every register at its reset value, the record word for word and equal to the transmitted bits. ``gatesim-x-start`` runs it on the netlist.
   * - ``test-top-random-start``
     - every flop and RAM of the block starts from random two-state values, then the modes test at 4,800 baud
     - ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` low through reset, every register at its reset value, first records word for word and equal to the transmitted bits
   * - ``test-top-noise`` (clock domains)
     - enabled cycles of every clock domain from sample 256 to sample 2,900 of the noise test, before the first burst, and over the whole test
     - ``sched``, ``front``, ``back``, ``sync`` and ``record`` never enabled with no context busy, ``scan``, ``engine`` and ``alloc`` closed in some cycles, every count in the log
   * - ``test-top-wake``
     - two BPSK bursts at 4,800 baud, the sink holding the first record's last word until the allocator loads the second burst's init token, so the token is offered in the cycle after the last busy context is released
     - scheduler enabled and the token taken in that cycle, records word for word
   * - ``test-top-slip``
     - four clean bursts of 64 data symbols (OQPSK and QPSK at both rates), then four bursts of ``curves-short`` with 256 data symbols, each rebuilt on its own channel seed from its name, after a reset: a BPSK burst whose timing stays just below the slip bound and three OQPSK bursts that slide past it (one by only 4 tau units), the same bursts as in ``model-decode``. These four were picked again when the timing acquisition changed and the bound became 98,304, and the checks stayed as they were
     - records word for word, the model's record OK with the whole payload for the first five and LOST from the slip watch with fewer data symbols than the payload for the last three, payload of the clean bursts equal to the transmitted bits
   * - ``test-top-half-symbol``
     - two bursts each of BPSK and OQPSK at both rates, at Eb/N0 of 12 dB with a random carrier phase, frequencies from -27 kHz to +27 kHz and a ramp of 100 Hz/s, timed so that the loop grid (MF samples 4 L0 + 4 k) lies half a symbol from the symbol instants. Half a symbol late and half a symbol early are the same point, so the two bursts of a pair differ in frequency, phase and ramp only. Every start sample is a multiple of 128 with the default ``GUARD``, so the timing fraction does not depend on the frame of first sighting. Payloads of 300 data symbols (one pilot block) for BPSK at 4,800 baud and OQPSK at 2,400, and 64 for the other two. The run takes about 27 s of CPU, build included, over 1.5 million cycles. ``test-top-half-symbol-seeds`` (longer run, about 9 CPU minutes) repeats it on twenty more seed names.
     - records word for word, exactly one OK record per burst with every payload bit equal to the transmitted bits, no OK record of another carrier, and the offset recomputed from the model's start sample within 1/32 symbol of half a symbol
   * - ``test-top-late-frames``
     - one sample per cycle for 20 frame steps after the floor is learnt, then the nominal rate, then the scanner stopped and started on both sides and a BPSK burst at 4,800 baud at 64 cycles per sample
     - ``CNT_SCAN_LATE`` between the ticks of the stretch less two and the ticks of the stretch, because the ring write takes every cycle and no tick can count twice, the late-frame interrupt alone in ``IRQ_STATUS``, the learning bit set after the stretch and clear 15 or 16 frames after its last tick, the burst's record word for word and equal to the transmitted bits
   * - ``test-top-tone-full``
     - 52 steady tones four bins apart across one enabled segment with allocation disabled, then a BPSK burst at 4,800 baud on the frequency of a former tone once its entry has aged out
     - at least 48 ignored tones and a tone-full count above zero, both equal to the model, no detection and no interrupt bit, no tone-full event during the burst, its record word for word
   * - ``test-top-tone-full-alloc``
     - the 52 tones with allocation enabled at 416 cycles per sample, then a BPSK burst at 4,800 baud once the entries have aged out
     - 32 detections more than drops and at least one drop, tone-full events, 32 NO_UW records word for word, the drop bit and ``irq_o``, the later record word for word, and the block's own assertions, with every context released after its last token has retired
   * - ``test-top-reset-tone-full``
     - the tones of ``test-top-tone-full`` and a reset while the table is full, with a sample, an ``IRQ_MASK`` write set up and ``m_axis_tready_i`` high in the first cycle after it, then 44 tones and a burst on a former tone
     - counters zero after the reset, no tone-full event with the 44 tones, which a table left full would refuse, the record word for word
   * - ``test-top-interrupts``
     - the bursts of ``test-top-drop`` with the drop bit unmasked, then ``IRQ_MASK`` and W1C writes, then three records whose last word the sink accepts one edge after, on the edge of and one edge before the access edge of a W1C of the record bit
     - ``irq_o`` raised by the drop with ``CNT_DROP`` at one, ``irq_o`` equal to ``IRQ_STATUS & IRQ_MASK`` after every write, a W1C of 0 or of other bits keeping the drop bit, the record bit set after a clear on the same edge as the event and cleared by a clear on the edge after it, then the checks of ``test-top-drop``
   * - ``test-top-slip-record``
     - four bursts of 300 data symbols whose carrier steps by 180 degrees at data symbol 100 (BPSK, 4,800 baud), 90 degrees at data symbol 120 (QPSK, 4,800 baud), 180 degrees at data symbol 60 (OQPSK, 4,800 baud) and 180 degrees after pilot symbol 3 (BPSK, 2,400 baud), and one clean BPSK burst
     - LOST with 256 data symbols and the slip field at 1 for each stepped burst, the data before the step equal to the transmitted bits, the clean burst OK with the slip field at 0, ``CNT_SLIP`` equal to the four records with the field set, records word for word
   * - ``test-top-overrun``
     - 32 BPSK bursts at 2,400 baud 2 kHz apart at 200 cycles per sample, with ``GUARD`` at 4,000 so that each context starts near its abort point, then a stretch of 8,704 samples in consecutive cycles with the scanner stopped, while two BPSK, two QPSK and two OQPSK bursts at 4,800 baud are past their UW and two BPSK bursts at 2,400 baud are in their preamble, then one OQPSK burst after the scanner has learned again
     - every OVERRUN record as described under Reference model, every other record word for word, one record per carrier, ``CNT_REC_OVR`` equal to the OVERRUN records sent, the overrun interrupt held while masked, raised when unmasked and cleared, every burst of the stretch ended as OVERRUN (the six locked ones with their data symbols so far equal to the transmitted bits, the other two without UW lock), as many aborts through the front as the scheduler issued, at least one void job and one lapped read, the burst after the stretch OK. In the coverage build, with its error limit raised, it hits ``scheduler_abort_c``, ``front_abort_c``, ``front_void_job_c``, ``ring_lapped_read_c``, ``record_overrun_c`` and ``irq_overrun_c``. 6.0 million cycles, 41 s wall and 84 s of CPU with the compile on the loaded machine
   * - ``test-top-reset-overrun``
     - the eight bursts of the stretch twice: a reset 8,448 samples into the stretch, before any record has left, and a reset while the fifth OVERRUN record waits on a stalled sink after the first four have raised the unmasked overrun interrupt, each followed by a QPSK burst at 4,800 baud
     - a sample accepted, an APB write set up and ``m_axis_tready_i`` high in the first cycle after each reset, every register at its reset value after the first, the four OVERRUN records sent before the second reset as under Reference model, the records after each reset word for word and equal to the transmitted bits. In the coverage build it hits the six cover points of ``test-top-overrun``, ``reset_in_traffic_c``, ``sample_after_reset_c`` and ``apb_setup_after_reset_c``. 5.8 million cycles, 32 s wall and 57 s of CPU with the compile
   * - ``test-top-write-tick``
     - at 64 cycles per sample, ``CTRL`` written with the scanner enable set in the tick cycle of frame 4 and cleared one cycle before the tick of frame 9, then, after ``CNT_CLEAR``, set one cycle before the tick of frame 14 and cleared in the tick cycle of frame 19
     - each access phase ending on the intended edge, counted from the edge that accepted the tick's sample, ``CNT_FRAMES`` at 4 (frames 5 to 8) and then at 6 (frames 14 to 19), so a write in the tick cycle of frame f is first seen by frame f + 1 and one a cycle earlier by frame f, and the counters equal to the model, which takes every write with its tick flag. In the coverage build it hits ``apb_write_at_tick_c``. 0.22 million cycles, 3.1 s wall with the compile
   * - ``test-top-uw-limit-low``, ``test-top-no-qpsk-uw-limit-low``
     - ten rounds, each after a reset: ``SCAN_CFG`` 0x0404_3050, one BPSK segment over -14,400 to +14,400 Hz with a payload of 64, committed, ``CTRL`` 3, and ``UW_LIMIT`` at 0, a drawn value from 1 to L0 - 3, L0 - 2, L0 - 1 and L0, where L0 (120 at 4,800 baud, 90 at 2,400) is the index of a context's first symbol beat, five rounds at each rate; a carrier of 150 LSB at a drawn frequency within 12 kHz of the band centre from sample 900 to 4,500, over noise of 40 LSB rms per component, at 64 cycles per sample
     - the rule of ``architecture.rst`` (UW search) that a symbol at or above the limit, before lock and with no candidate held, ends the burst as NO_UW whether or not its timed flag is set: ``UW_LIMIT`` reads back, one detection and one model allocation at the segment's rate, no drop, exactly one record, NO_UW with 8 words, no symbols and a zero timestamp, within 150 Hz of the carrier, matched with the model, its last word before sample S0 + 288 sps (where the default limit would end the burst), ``CNT_REC_NOUW`` at one, and no assertion of the block. 3.3 million cycles, 19 s to 26 s wall with the compile, each build. As a test of ``make test`` it joins the coverage runs, where it passed in 147 s wall
   * - ``test-top-capacity-two-frames``
     - noise of 40 LSB rms per component, ``SCAN_CFG`` with a learning period of 4 frames, ``GUARD`` 0, ``IRQ_MASK`` 0xF, four segments at 4,800 baud (-15,300 to -7,650 Hz BPSK with a payload of 4, -7,650 to 0 Hz QPSK with 2, 0 to 7,650 Hz OQPSK with 3, 7,650 to 15,300 Hz BPSK with 1 to 4, drawn), 32 bursts at Eb/N0 of 15 dB, carrier i at -13,842.4 + 900 i Hz in its segment's mode, the centre of its first symbol drawn from sample 650 to 906; 64 cycles per sample until ``BUSY`` shows more than four contexts, then 416, and the stream runs on until ``STATUS`` shows the pipeline idle and then for two frames, so every release reaches ``BUSY``
     - 32 detections, no drop, one record per carrier by the nearest frequency and none OVERRUN, every record matched with the model, no context with two records and no context allocated twice by the model, detections equal records plus drops at the end. The payloads are short and the records overlap in frequency, so payload bits are not checked. The seed name is ``top_capacity_two_frames_1`` (``TB_SEED_capacity-two-frames`` in ``dv/tb.mk``). On it the BPSK carrier at 7,757.6 Hz (first symbol at sample 839.1) lies 0.14 bin below its bin centre and three bins above an OQPSK carrier of twice its power, and is confirmed only through the far shoulder of the peak tests (``architecture.rst``, Peak tests). 1.75 million cycles, 17 s to 24 s wall with the compile
   * - ``test-top-shoulder-neighbour``
     - noise of 40 LSB rms per component, the reset values of the scanner settings and ``GUARD``, four segments with payloads of 64 (-14,400 to -9,486 Hz QPSK and -9,486 to -4,800 Hz BPSK at 2,400 baud, 4,800 to 9,486 Hz BPSK and 9,486 to 14,400 Hz OQPSK at 4,800 baud), and four bursts at Eb/N0 of 15 dB, all starting at sample 3,000 with no timing offset, at 64 cycles per sample: a BPSK burst at -9,036 Hz with a QPSK burst at -9,936 Hz, and a BPSK burst at 9,036 Hz with an OQPSK burst at 9,936 Hz (carrier phases 30, 200, 110 and 300 degrees). Each BPSK carrier lies 0.12 bin from the centre of bin -30 or +30 towards its neighbour, which has twice its carrier power, below it in the first pair and above it in the second. The stream runs on until ``STATUS`` shows the pipeline idle and then for two frames
     - 4 detections, no drop, exactly one record per burst by the nearest frequency, each with the mode, rate and segment of its burst and none OVERRUN, no record more than 450 Hz from every carrier, every record matched with the model, detections equal records plus drops at the end. The carriers of a pair overlap, so payload bits are not checked. The seed name is ``top_shoulder_neighbour``. Both BPSK bursts are confirmed only through the far shoulder ``E`` of ``architecture.rst`` (Peak tests). With ``min(S[k-1], S[k-2])`` as the shoulder, in the block and the model alike, neither is, and the test fails with 2 detections and 2 records. 0.89 million cycles, 6 s to 9 s wall and 21 s to 24 s of CPU with the compile
   * - ``test-top-lone-line``
     - noise of 40 LSB rms per component, ``SCAN_CFG`` 0x0404_3050, one OQPSK segment at 4,800 baud from -14,400 to 14,400 Hz with a payload of 256, committed, every other register at reset, ``CTRL`` 3, 64 cycles per sample, and one OQPSK burst at -530.9 Hz and 15 dB with 256 data symbols, the centre of its first symbol at sample 1,095.1
     - ``CNT_DETECT`` 1, ``CNT_DROP`` 0, ``CNT_REC_OK`` 1, exactly one record, OK with its 256 symbols and every payload bit right, none more than 450 Hz from the carrier, every record matched with the model. The seed name is ``top_lone_line_13``, on which the model without the screen confirms the burst's lower line in frame 34 and its context ends as LOST
   * - ``test-top-busy-line``
     - the case of R11 in ``design_review.rst``: burst A (BPSK, 12 dB, 16 data symbols) at -144.5 Hz with its first symbol at sample 1,126.4, burst B (BPSK, 22 dB, 64 data symbols) at 2,293.9 Hz from sample 2,448.0 on A's upper line, two BPSK segments at 4,800 baud split at 1,074.7 Hz with payloads of 16 below and 64 above, noise and settings as in ``test-top-lone-line``
     - ``CNT_DETECT`` 2, exactly one record per burst by the nearest frequency in the burst's own segment and no other, B's record OK with every payload bit right, ``CNT_REC_OK`` equal to the OK records, every record matched with the model. B lies in A's band during A's UW and data, so A's status is not checked. The seed name is ``top_busy_line_27``, on which the model without the screen confirms A's lower line in frame 34 as a third detection
   * - ``test-top-capacity-open``, ``test-top-noise-open``
     - the capacity and noise tests with ``gate_test_en`` forced high from the testbench, so every clock gate is open and the hold checks of every domain can fail
     - records word for word against the model and equal to those of the gated run (the record digest of both logs)
   * - ``test-top-banks-open-*``
     - the capacity, noise, register-write and APB tests with ``gate_test_en`` forced high from the testbench and the bank hold checks compiled in (``CBD_GATES_OPEN``)
     - records word for word and counters as in the gated runs, no bank changes without its write
   * - ``test-top-no-qpsk-*``, ``test-top-no-esn0-*``
     - the modes test at 4,800 baud and the moderate test (both rates) in the builds with ``CBD_NO_QPSK`` and ``CBD_NO_ESN0``, and ``test-top-uw-limit-low`` (BPSK alone) in the build with ``CBD_NO_QPSK``, against the model reset with the same options
     - ``BUILD`` value, segments written with QPSK modes read back as BPSK and take BPSK bursts, Es/N0 field zero
   * - ``mutants``
     - planted faults from ``dv/mutants/table.tsv``, each run against its test on a copy, and the equivalence proofs of the rows that claim one (``mutant-proofs``)
     - every row killed, proved equivalent or waived
   * - ``coverage``
     - every top-level test of the default build except ``test-top-random-start``, in a Verilator build with line and branch coverage and the cover points below
     - 90% of RTL lines and of RTL branches, every cover point reported as hit or not hit

We timed the tests of late frames, the tone table, the interrupts and the slip field one at a time with their make targets, on the shared machine at a load average of 30 to 40 on 8 cores. Wall times include the simulator's compile of the testbench and vary by a factor of two between runs there, so the simulator's CPU time is given as well.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Target
     - Cycles
     - Wall time
     - CPU time
   * - ``test-top-late-frames``
     - 2,427,656
     - 13 s
     - 20 s
   * - ``test-top-tone-full``
     - 792,075
     - 16 s to 22 s
     - 16 s to 18 s
   * - ``test-top-tone-full-alloc``
     - 7,003,902
     - 45 s
     - 65 s with the compile
   * - ``test-top-reset-tone-full``
     - 1,046,232
     - 19 s to 26 s
     - 19 s
   * - ``test-top-interrupts``
     - 9,862,033
     - 98 s to 276 s
     - 97 s
   * - ``test-top-slip-record``
     - 1,527,459
     - 27 s to 47 s
     - 24 s

Most top-level tests send a sample every 64 cycles, the scanner rate with up to 4 demodulating contexts. ``test-top-capacity``, ``test-top-capacity-close`` and ``test-top-nominal`` send the bursts at the nominal 833 cycles per sample, where the catch-up bound applies, and ``test-top-drop`` and the stall of ``test-top-stall-ring`` at 416, the spacing of 32 demodulating contexts. In ``test-top-capacity-close`` and ``test-top-nominal`` the first 3,000 samples, noise only while the scanner learns its floor, come at 64 cycles per sample, and the spacing changes at the start sample of the first burst. No context is allocated before then, and the scanner is sample-exact at 64 cycles, so the records, their catch-up and every check are those of a run at one spacing throughout. ``test-top-capacity`` keeps the nominal spacing from its first sample, because the power flow reads its noise before the first burst at that spacing. The capacity tests and ``test-top-drop`` also stop the input 1,500 samples after the end of the last burst instead of 3,000, as ``test-top-nominal`` does. Every context has finished by then, and one that had not would stay busy and fail the quiescence check. With both changes the four tests kept their record digests and worst catch-up, and took these cycles:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Test
     - Cycles before
     - Cycles after
   * - ``test-top-capacity``
     - 11,716,444
     - 10,466,944
   * - ``test-top-capacity-close``
     - 11,424,894
     - 7,869,163
   * - ``test-top-nominal``
     - 10,833,440
     - 8,527,209

Formal proofs
-------------

SymbiYosys proves at small sizes what simulation reaches least often. Each harness in ``formal/`` drives its unit from free inputs that keep to the unit's interface rules and checks immediate assertions. The three harnesses share their reset (held in the first cycle, released after it) through ``formal/cbd_formal_reset.svh``. ``make formal`` runs every proof together with the bounded and reachability runs below. A proof that fails, is left undecided or runs past its one-hour limit fails the target, and so does a cover that is not reached within its depth. The allocator proof is described with its test above.

.. list-table::
   :header-rows: 1
   :widths: 28 28 44

   * - Target (task)
     - Size and method
     - Properties
   * - ``formal-scheduler`` (tokens)
     - 4 contexts, k-induction, depth 4
     - one token per context from grant to retire, and a context with a job or an abort due is passed over by fewer than 4 grants
   * - ``formal-scheduler`` (pointers)
     - 2 contexts, 256-sample ring, k-induction, depth 2
     - a job is issued only once it is written and before its abort point, an abort only after it, and every job token carries the start of its job
   * - ``formal-scheduler-bmc`` (bmc)
     - 2 contexts, bounded to 8 cycles
     - all of the above, without the harness invariants
   * - ``formal-scheduler-bmc`` (bmc_tokens)
     - 4 contexts, bounded to 24 cycles
     - one token per context and the grant bound, without the harness invariants
   * - ``formal-record`` (bmc)
     - finishes on 4 contexts of up to 12 symbols, bounded to 24 cycles
     - words only while a record is owed, records in finish order under their own context, tlast on the last word of each record and on no other, the release with that word only and for that context, and every owed record held by the unit, so none is lost and a second finish of a context adds none
   * - ``formal-allocator-cover``
     - 4 contexts, depth 60, settings held (below)
     - allocation, release, two entries expiring in one frame
   * - ``formal-scheduler-cover``, ``formal-record-cover``
     - depth 24 and 28
     - job, abort, a job one sample before the abort point, contested grant, a context passed over three times, live edge, one and two records owed, duplicate finish, record with soft values, the first word of a second record

The scheduler harness assumes at most one sample per cycle, a write count that starts anywhere and does not wrap, init tokens for idle contexts within 2^21 samples of the write count, retires only of tokens that have left, releases only of finished contexts with no token out, and fewer than 2^14 - 1 jobs per burst. The induction tasks add invariants that tie the registered compares, the kept start bits and the token's place to the harness's own full start samples, and the issue stage's high part less one to its high part. The pointer task runs on two contexts because each context's pointers are independent and the proof takes about six minutes.

The proofs step every flop on every clock and cannot take a derived clock, so the harnesses read ``formal/cbd_clock_gate.sv`` in place of the gate, which passes every edge as a gate with ``test_en_i`` high does. The proofs therefore cover the banks with their hold multiplexers but not the gate enables, which the simulations check.

An allocation takes ten frames with a sighting, and the allocator spends at least five cycles on a frame with one peak (lookup, apply, release, age and idle), so allocation is first reached in step 52. The frame length is fixed in the RTL, so the cover task keeps the full depth and shrinks the inputs instead: allocation enabled, one enabled 4,800-baud segment over the whole band, a fixed merge radius, guard and write count, per-burst settings of zero, and peaks on three tones 1,024 apart. Peak power, markers, releases and the token handshake stay free. A trace that reaches a cover under these assumptions is also a trace of the unconstrained harness. The traces are written from the solver's witness by simulation (``vcd_sim``), since reading every signal of a 60-step trace back from the solver took minutes.

The record harness reads zero from the record RAM banks, because no control path reads them, so soft-value content is left to ``test-record``. The record proof is bounded because induction would need invariants over the finish queue and the header RAM. 24 cycles hold one whole record and the first word of the next (``second_record_c`` is reached in step 23).

Every property is also a concurrent assertion at the end of ``cbd_scheduler`` or ``cbd_record_out``, and runs in ``test-scheduler``, ``test-record`` and the top-level tests. We planted one fault for each property in a copy of the RTL and ran the bounded proof and the unit test on it:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Planted fault
     - Proof fails at
     - Simulation fails at
   * - a job let through at the abort point when no sample arrives in that cycle
     - ``job_before_abort_point_a``
     - ``job_before_abort_point_a``
   * - an abort one sample before the abort point
     - ``abort_after_abort_point_a``
     - not reached by ``test-scheduler``
   * - a job token that starts one job late
     - ``token_start_a``
     - ``token_start_a``
   * - a grant to a context with a token in flight (as row m29)
     - ``issue_single_a``
     - ``one_token_in_flight_a``
   * - an issue stage that never empties, so a token is sent twice
     - ``token_single_a``
     - ``one_token_out_a``
   * - a fixed-priority grant
     - ``grant_within_a`` (bmc_tokens, step 11)
     - ``grant_within_a``, once the testbench's error limit is lifted
   * - an order queue read pointer that steps by two
     - ``first_word_a``
     - ``record_order_a``, ``record_whole_a``, ``release_with_last_a``
   * - one soft-value word too many
     - ``tlast_position_a``
     - ``record_whole_a``
   * - a release on every word
     - ``release_last_word_a``
     - ``release_with_last_a``, ``nothing_lost_a``, ``word_owed_a``
   * - a second finish of a context kept
     - ``owed_held_a``
     - ``nothing_lost_a``
   * - finishes of odd contexts dropped
     - ``owed_held_a``
     - ``nothing_lost_a``

The faults were planted by hand in copies under ``build/`` and run with the bounded tasks of each harness and the unit test. The fixed-priority grant cannot starve a context on two contexts, because a granted context stays in flight for several cycles, so it was run on four. The early abort needs a sample to arrive in the one cycle where the context is one sample short of its abort point, which ``test-scheduler`` does not arrange, so that assertion is covered by the proof alone.

The two planted faults with an equivalent disposition, m12 in the carrier loop and m16 in the allocator, are proved with EQY on the default build of their unit (``make mutant-proof-m12``, ``make mutant-proof-m16``). Each proof compares a snapshot of ``rtl/`` with a copy of it that carries the row, planted by ``formal/mutants/plant.py``.

In the m16 proof both sides start from their own reset state, and the allocator reads the proofs' clock gate with ``clk_i`` and ``free_clk_i`` clocked alike. The row changes only the reset value of ``free_hit_q``, so ``free_hit_q`` and the state machine are kept out of the match points, and every partition that reads ``free_hit_q`` holds both copies of the state machine. The ``slow_hits`` partition is two copies of the same adders and compares. Induction left it open at the one-hour limit, so that partition skips induction and goes straight to the PDR strategy, which proves it in about a second. The next-state partitions of the tone table and the screen table (``tones_d``, ``screens_d``) and the merge compare skip induction too. Induction on ``screens_d`` ran for 38 minutes without a result. With PDR the whole m16 proof took 13.7 minutes on two threads, 10 of them on ``tones_d``.

Coverage
--------

``make coverage`` builds the top-level testbench in Verilator with line and branch coverage and runs each top-level test of the default build as a make job of its own, so ``make -j`` runs them side by side. A run counts only when it exits with zero and prints the testbench's PASSED line, and a failed run fails the target. The runs are merged, and ``scripts/coverage_summary.py`` gives lines and branches of every RTL file and in total. The target fails below 90% of lines or of branches, on a coverage file line it does not parse, when a cover point of ``dv/tb/cbd_tb_cover.sv`` is missing from the merged data, and when a cover point is not hit and not listed in ``dv/coverage_unhit.tsv`` (below). A line counts as hit when any block that holds it ran, over all instances of its module.

Verilator inlines every task into the process that calls it. With every test inlined into the one process of ``run_test``, that process became a single C++ function of about 270,000 lines in a 21 MB file, and GCC had not compiled it after 30 CPU minutes even without optimization. ``run_test`` therefore starts each test in a fork of its own, which Verilator emits as a function of its own, and the largest function now has about 29,000 lines. The files that hold only test processes are compiled without optimization, and so is the start-up code. Both run seldom and take most of the compile time. The rest of the model is compiled with ``-O2``. The files without optimization do not read the precompiled header, because GCC refuses a header compiled at another level. The testbench's own files carry no coverage points (``dv/tb/cbd_tb_coverage.vlt``), so only the block and the cover points are counted. The coverage build leaves out the testbench's force of ``gate_test_en`` and stops a run that asks for it. With the force in the model, Verilator read the test enable of every clock gate through its force logic, and ``modes-4800`` took 41.0 s of CPU instead of 36.5 s with the same coverage, so the ``-open`` runs cannot run in this build. In Verilator the testbench starts the reset synchronizer at one. With a two-state start at zero its output never fell, and flops behind closed clock gates, which see no clock edge during reset, kept zero instead of their reset values.

We measured the build and the runs on a shared machine with a load average of 30 to 70 on its 8 cores, so wall times there are several times those of an idle machine. CPU times are given where they are steadier.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Build or run
     - Before the split
     - After the split
   * - C++ compile of the model, every fast file with ``-O2``, three jobs
     - not finished after 38 minutes (30 CPU minutes on the test process file alone, at ``-O0``)
     - 19 minutes wall, 24 CPU minutes
   * - largest test process file at ``-O0``, ``-O1``, ``-O2``
     - 21 MB, see above
     - 2.1 MB, 12 s, 55 s and 94 s of CPU
   * - ``modes-4800``, 936,065 cycles
     - 348 s (model at ``-O0``)
     - 61 s of CPU (model at ``-O2``)
   * - ``apb``, 314,730 cycles
     - not run
     - 20 s of CPU

The whole of ``make coverage`` (build, 26 runs and the summary) took 19.5 minutes on the idle machine with ``-j8``, 106 CPU minutes in all, and every run passed with its records matched with the model. That was before the changes under "CI run time" below. The runs of the longest tests are listed first in ``COVERAGE_LONG_TESTS``, so that make starts them first.

Verilator does not count some blocks. A block that leaves a function by ``return`` gets no counter at all, and some functions called from continuous assignments are counted only in the model's start-up code. Neither count says whether a test ran the block. ``scripts/coverage_uncounted.py`` reads the model's C++ sources and lists every RTL point of either kind, and the summary leaves them out of the figures and gives their number. This build has 92 such points (73 line points and 19 branch points).

Over the 41 top-level tests of the default build, ``make coverage`` on the RTL with the allocator's screen table gave 99.1% of lines and 97.0% of branches, and hit all 40 cover points, with ``dv/coverage_unhit.tsv`` empty. The exclusion rules took 114 points. ``cbd_regs`` (85.7% of branches) and ``cbd_ram_row`` (50%) are below 90%, because the hold arm of a register bank behind its own clock gate runs only when the gate passes an edge without a write, as in the ``-open`` runs, which the coverage set does not hold.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines hit
     - Branches hit
   * - ``cbd_allocator.sv``
     - 156 of 159 (98.1%)
     - 123 of 128 (96.1%)
   * - ``cbd_back.sv``
     - 83 of 83 (100.0%)
     - 76 of 76 (100.0%)
   * - ``cbd_back_datapath.sv``
     - 19 of 19 (100.0%)
     - 2 of 2 (100.0%)
   * - ``cbd_carrier.sv``
     - 131 of 131 (100.0%)
     - 56 of 56 (100.0%)
   * - ``cbd_carrier_estimate.sv``
     - 45 of 45 (100.0%)
     - 38 of 38 (100.0%)
   * - ``cbd_clock_gate.sv``
     - 1 of 1 (100.0%)
     - 2 of 2 (100.0%)
   * - ``cbd_cordic.sv``
     - 4 of 4 (100.0%)
     - 10 of 10 (100.0%)
   * - ``cbd_divider.sv``
     - 10 of 10 (100.0%)
     - 14 of 14 (100.0%)
   * - ``cbd_esn0.sv``
     - 38 of 38 (100.0%)
     - 44 of 45 (97.8%)
   * - ``cbd_frame_sync.sv``
     - 95 of 98 (96.9%)
     - 80 of 83 (96.4%)
   * - ``cbd_front.sv``
     - 13 of 13 (100.0%)
     - 32 of 32 (100.0%)
   * - ``cbd_front_lane.sv``
     - 80 of 80 (100.0%)
     - 76 of 77 (98.7%)
   * - ``cbd_log2.sv``
     - 4 of 4 (100.0%)
     - 4 of 4 (100.0%)
   * - ``cbd_matched_filter.sv``
     - 29 of 29 (100.0%)
     - 61 of 63 (96.8%)
   * - ``cbd_ram_row.sv``
     - 1 of 1 (100.0%)
     - 1 of 2 (50.0%)
   * - ``cbd_record_out.sv``
     - 97 of 98 (99.0%)
     - 48 of 48 (100.0%)
   * - ``cbd_regs.sv``
     - 119 of 119 (100.0%)
     - 48 of 56 (85.7%)
   * - ``cbd_reset_sync.sv``
     - 1 of 1 (100.0%)
     - 2 of 2 (100.0%)
   * - ``cbd_sample_ring.sv``
     - 12 of 12 (100.0%)
     - 20 of 20 (100.0%)
   * - ``cbd_scanner.sv``
     - 16 of 16 (100.0%)
     - 40 of 42 (95.2%)
   * - ``cbd_scanner_bins.sv``
     - 36 of 36 (100.0%)
     - 104 of 106 (98.1%)
   * - ``cbd_scanner_fft.sv``
     - 88 of 88 (100.0%)
     - 37 of 38 (97.4%)
   * - ``cbd_scheduler.sv``
     - 36 of 36 (100.0%)
     - 44 of 48 (91.7%)
   * - ``cbd_sram_1p.sv``
     - 2 of 2 (100.0%)
     - 4 of 4 (100.0%)
   * - ``cbd_sram_2p.sv``
     - 2 of 2 (100.0%)
     - 4 of 4 (100.0%)
   * - ``cbd_sync_correlator.sv``
     - 68 of 68 (100.0%)
     - 34 of 35 (97.1%)
   * - ``cbd_timing.sv``
     - 89 of 93 (95.7%)
     - 36 of 37 (97.3%)
   * - total
     - 1,224 of 1,235 (99.1%)
     - 1,010 of 1,040 (97.1%)

The two branches of ``cbd_scanner_bins`` that no test reaches are the idle wait for a start, which sees no edge, because the bin pass's clock opens only with the start (the ``-open`` runs pass through it), and a frame marker that waits on a full peak FIFO, which a test could reach by holding the allocator in its lookup step for about a frame and none does.

The last quadrant rotation of ``cbd_esn0`` and the ``default`` arms of the state machines in ``cbd_allocator``, ``cbd_frame_sync`` and ``cbd_record_out`` are missed and have not been reviewed against the RTL yet. In ``cbd_allocator`` no top-level test confirms a PENDING tone while allocation is disabled or after its tone has left every segment, so the IGNORED arm of the confirmation is missed at the top level. ``test-allocator`` reaches it (``enable_mid_carrier``, ``screen_ignored``, ``screen_out_of_band``).

``test-top-random-start`` is left out, because Verilator draws random initial values for the testbench's variables as well as for the block's, and that is not the test. The builds without QPSK or Es/N0 and the runs on the SRAM macro models are not the default build and are not run here.

Exclusions are listed in ``dv/coverage_exclusions.tsv``, one region a line with its reason, and the summary gives the number of points each rule took. A rule without a last line takes each matching line alone. A region may hold only code that cannot run in a passing test of the default build. The target writes every line and branch that no test reached to ``build/coverage/uncovered.txt``.

The cover points are concurrent ``cover property`` statements in ``cbd_tb_cover.sv``. The module looks into the block by hierarchical names, so only the coverage build instantiates it (``CBD_TB_COVER``). The summary lists every point as hit or not hit with its count.

A point may stay unhit only with a line in ``dv/coverage_unhit.tsv``, which gives the point, its state and a reason or a test:

- ``unreachable``: no input at the ports can reach the point, and the reason names the RTL behind it,
- ``awaited``: a top-level test that is not merged yet is written to hit it, and the line goes when that test is merged,
- ``untested``: an input reaches the point, but no top-level test arranges it yet.

The target fails when the list is missing or has a line it does not parse, names a point that is not in ``cbd_tb_cover.sv``, lists a point that is hit, or lists a point as awaited from a test that ran in the coverage set without hitting it. So the list can only shrink as tests are merged. With the 26 tests above, 25 points are hit and the list holds the other 15:

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Cover point
     - State
     - Reason or test
   * - ``ring_fetch_at_write_count_c``
     - unreachable
     - The scheduler issues a job only once its last sample is written (``job_written_a``, and the pointer proof of ``formal-scheduler``), and the front fetches exactly the samples of the job. A fetch index is therefore always below the write count, and the compare of ``fetch_req_i.index`` with ``count_q`` in ``fetch_ready`` of ``cbd_sample_ring`` never holds a request back.
   * - ``ring_scan_at_write_count_c``
     - unreachable
     - The scanner reads frame f (samples 128 f to 128 f + 255) only after the tick that accepts sample 128 f + 255. A scan index is therefore always below the write count, and the compare of ``scan_req_i.index`` with ``count_q`` in ``scan_ready`` of ``cbd_sample_ring`` never holds a request back.
   * - ``apb_write_at_tick_c``
     - untested
     - A write whose access phase ends in the cycle that accepts a sample of index 127 modulo 128 (from 255 on) reaches it. The model takes the tick flag of every write, but no top-level test times a write to that cycle, and at 64 cycles per sample a tick comes once in 8,192 cycles, so an untimed write meets it about once in 8,192 writes.
   * - ``scheduler_abort_c``, ``front_abort_c``, ``front_void_job_c``, ``ring_lapped_read_c``, ``record_overrun_c``, ``irq_overrun_c``
     - awaited
     - ``test-top-reset-overrun``
   * - ``scanner_late_frame_c``, ``irq_scan_late_c``
     - awaited
     - ``test-top-late-frames``
   * - ``alloc_tone_full_c``, ``alloc_ignored_c``
     - awaited
     - ``test-top-tone-full``
   * - ``irq_drop_c``
     - awaited
     - ``test-top-interrupts``
   * - ``record_slip_c``
     - awaited
     - ``test-top-slip-record``

Both unreachable points were read from the RTL and the specification, not run. The compares of the request index with the write count that they watched were then removed from ``cbd_sample_ring``, together with the two points, and assertions on the requests took their place (see Sample ring in ``architecture.rst``). The ring's unit testbench now raises a request only once its sample is counted. ``test-top-write-tick`` hits ``apb_write_at_tick_c``, so that line left the list too. ``test-top-overrun`` (a known issue, so outside the coverage set), ``test-top-reset-tone-full`` and ``test-top-slip-record`` are expected to hit some of the same points, and each awaited point names the one test in the coverage set that we expect to hit it first.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Plan entry
   * - ``sample_after_reset_c``, ``apb_setup_after_reset_c``
     - a sample accepted and an APB setup phase in the first cycle after reset (``test-top-reset-idle``)
   * - ``reset_in_traffic_c``
     - reset while contexts are busy (``test-top-reset``)
   * - ``apb_error_read_c``, ``apb_error_write_c``, ``apb_error_strobe_c``
     - every PSLVERR case: a read of a write-only or unknown address, a refused write, a partial strobe
   * - ``apb_write_at_tick_c``
     - a register write in the cycle of a frame tick (``test-top-write-tick``)
   * - ``ring_both_clients_c``
     - both clients waiting for the read port
   * - ``ring_lapped_read_c``
     - a lapped read (``test-top-overrun``, ``test-top-reset-overrun``)
   * - ``scanner_late_frame_c``
     - a late scanner frame
   * - ``alloc_detection_c``, ``alloc_merge_c``, ``alloc_drop_c``, ``alloc_ignored_c``, ``alloc_out_of_band_c``, ``alloc_expired_c``, ``alloc_tone_full_c``, ``alloc_release_c``
     - every allocator event and a release
   * - ``alloc_all_busy_c``
     - every context owned (33rd burst)
   * - ``scheduler_abort_c``, ``front_abort_c``, ``front_void_job_c``
     - an abort issued and passed through the front, a void job (``test-top-overrun``, ``test-top-reset-overrun``)
   * - ``record_ok_c``, ``record_lost_c``, ``record_no_uw_c``, ``record_overrun_c``, ``record_slip_c``
     - every record status, and a record with a slip
   * - ``finish_bpsk_2400_c`` to ``finish_oqpsk_4800_c``
     - a record of every mode and rate
   * - ``record_stall_all_busy_c``
     - the record sink stalled with every context owned (``test-top-stall-ring``)
   * - ``irq_drop_c``, ``irq_overrun_c``, ``irq_record_c``, ``irq_scan_late_c``
     - the interrupt raised by each of its causes
   * - ``irq_clear_at_record_c``, ``irq_clear_at_record_event_c``
     - a W1C of the record bit in the cycle its last word is accepted at the ports, and in the cycle of the block's record event (``test-top-interrupts``)

The figures and the list of points not hit above come from a run of the whole target before the tests of late frames, the tone table, the interrupts and the slip field were added. The run of commit 33edac3 with those tests hits every point. Each of those tests passed in the coverage build on its own (``make build/coverage/<test>.dat``), and together they hit these points: ``scanner_late_frame_c`` and ``irq_scan_late_c`` (``test-top-late-frames``), ``alloc_tone_full_c`` and ``alloc_ignored_c`` (``test-top-tone-full``, ``test-top-reset-tone-full``), ``record_slip_c`` (``test-top-slip-record``), and ``irq_drop_c``, ``irq_record_c``, ``irq_clear_at_record_c`` and ``irq_clear_at_record_event_c`` (``test-top-interrupts``). ``test-top-tone-full-alloc`` joined the coverage runs when its fault was fixed (D18 in ``doc/design_review.rst``), and it has not been run in the coverage build. In the coverage build ``test-top-interrupts`` took 473 CPU seconds, as long as ``test-top-drop``, so it starts with the long runs.

CI run time
-----------

CI runs ``.ci/run`` on a clean clone. The script installs what is missing, builds the coverage model with ``make coverage-model`` and then runs the test command of the README with ``-j$(nproc)``. The model is built in a make call of its own because make starts the jobs of one call in the order of its goals, and reaches the runs of a model built during the call only after every other goal has its jobs out. With one call the coverage runs, the longest jobs, started last.

We timed every recipe of the test command (user and system CPU time) on clean clones, on the shared 8-core machine with a load average of 25 to 45, so the figures are those of a loaded machine. The first column is commit 7ddbb40, and the second is commit 552d425 with the changes of this section.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Part of the test command
     - Jobs
     - CPU minutes before
     - CPU minutes after
   * - coverage model, Verilator and C++ compile (``coverage-model``)
     - 1
     - 6.8
     - 6.0
   * - coverage runs (``coverage``)
     - 26
     - 69 (estimate)
     - 55.9
   * - top-level runs in the simulator (``test-top-*``)
     - 33
     - 22.7
     - 21.3
   * - unit tests, model and channel checks, ``curves-quick``, ``lint``, ``elab`` and the known issues
     - 54 and the lint and elaboration runs
     - 4.9
     - 4.9
   * - proofs and reachability runs (``formal``)
     - 9
     - 11.8
     - 11.8
   * - planted faults and their two proofs (``mutants``)
     - 3
     - 14.7
     - 14.7
   * - total
     -
     - 130
     - 115

The coverage runs of 7ddbb40 were not timed one by one. Their figure is that of 552d425 scaled by the cycles of the 26 tests (97.3 million before and 88.5 million after, from the simulator's logs) and by the rate of the two models on ``modes-4800``, which took 41.0 s of CPU before and 36.5 s after for its 936,065 cycles, both runs side by side. At 552d425 ``make coverage`` passed with the figures of the table above (98.2% of lines, 95.6% of branches, 25 of 40 cover points hit and the other 15 listed) in 1,694 s with ``-j3`` on the loaded machine, after ``make coverage-model`` had taken 279 s on two cores (``-j2``). Per cycle the coverage model is several times slower than the simulator, and more so on the tests at 416 and 833 cycles per sample, where the block is idle in most cycles, so cycles saved there count most. The ``m16`` proof of ``mutants`` was not timed here, and its 6 minutes are the figure of the README. Of the 33 runs in the simulator, the 26 of the coverage set were timed (18.3 CPU minutes before), and the open, reduced-build and random-start runs are counted at the time of the same test in the default build.

The time went down through three changes:

- the coverage model is built before the test command, so the coverage runs start first (no CPU saved, but no long run is left for the end);
- the coverage build leaves out the force of ``gate_test_en`` (11% of every coverage run);
- ``test-top-capacity-close`` and ``test-top-nominal`` send their noise before the first burst at the scanner rate, and the capacity tests stop their input 1,500 samples after the last burst (7.1 million cycles fewer, with the same records). The same change to ``test-top-drop`` was not kept, because ``test-top-interrupts`` shares its set-up.

The longest jobs are now the coverage runs of ``test-top-stall-ring`` (11.1 million cycles, 7.0 CPU minutes), ``test-top-capacity`` (10.5 million, 6.3), ``test-top-drop`` and ``test-top-nominal`` (5.2 and 5.1), ``test-top-capacity-close`` (4.8) and ``test-top-slip`` (3.7). Outside coverage the longest is ``mutant-runs`` (5.5 CPU minutes, one row at a time on two cores).

With 115 CPU minutes the test command needs at least 57 minutes on two cores, and we expect about 59 (an estimate, not a measurement). That is at the limit of 60 minutes and leaves no room for the seven top-level tests still to come, each of which adds a run in the simulator and one in the coverage model (about 3 CPU minutes for a test of 4 million cycles at 64 cycles per sample). The whole of ``.ci/run`` was not timed on two or on eight cores after these changes, because on the loaded machine such a run would not have ended in the time we had. On eight cores we expect 17 to 20 minutes on an idle machine, set by the model build (about 2 minutes) and the longest coverage run. The run of ``.ci/run`` on eight cores before the changes took 1,606 s.

The ``.ci/run`` of commit 33edac3, with the ten top-level tests added since (late frames, the tone table twice and its reset, the interrupts, the slip field, the overrun tests, the frame-tick write and the half-symbol test), passed on a clean clone with an empty HOME in 1,128 s on the 8-core machine at a load average of about 7. The ``.ci/run`` of commit 62bd3d1, with ``test-top-uw-limit-low`` in two builds and ``test-top-capacity-two-frames`` as a known issue added, passed on a clean clone with an empty HOME in 4,321 s (72 minutes) held to two cores of that machine with ``taskset``. It had finished the coverage model and its 37 runs after 46 minutes. That is 12 minutes over the aim of 60 minutes on two cores. The ``.ci/run`` of commit fcd69db, with ``test-top-capacity-two-frames`` and ``test-top-shoulder-neighbour`` in the suite and the coverage set, the neighbour cases of ``scanner-neighbour`` and ``model-lone-bursts`` (a known issue) added, passed in the same way in 3,900 s (65 minutes), with 110 targets passed and 2 known issues failing. It had finished the coverage model and its 39 runs after about 50 minutes. The run of commit 9fc98c7, whose change is the model runs' shared header and build rule, passed the same way in 4,267 s (71 minutes). The ``.ci/run`` of commit 2a239ed, with the allocator's screen table, ``test-top-lone-line`` and ``test-top-busy-line`` in the suite and the coverage set, the screen cases of ``test-allocator``, ``model-lone-bursts-no-uw`` and ``model-busy-line`` (a known issue), and an m16 proof of about 14 minutes, passed the same way in 3,921 s (65 minutes), with 114 targets passed and 2 known issues failing (``model-decode-oqpsk-timing-step``, ``model-busy-line``). The commits after it change documents and a comment only.

Invariants
----------

At quiescence the testbench checks that detections equal records plus drops plus busy contexts, that no record arrives without an allocation, and that every counter equals the model's. The RTL carries the same invariants as assertions, and the allocator's ownership properties are also proved.

Gate-level simulation
---------------------

``make gatesim`` runs the netlist that ``make synth`` writes for the default build with the SRAM macros (``cbd_top.v``, kept by unit) in the top-level testbench. Cells and macros are the PDK's simulation models with their timing blocks off, so the runs have zero delay and no timing annotation. Every flop and macro word starts unknown. The target refuses a netlist that is older than any file of the RTL list. It is not part of ``make test``, because each run takes several minutes.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Target
     - Run
     - Checks
   * - ``gatesim-modes-4800``
     - ``test-top-modes-4800`` on the netlist, 936,000 cycles in about 6 CPU minutes
     - three OK records, one of each mode, word for word with the model and equal to the transmitted bits, counters at quiescence
   * - ``gatesim-x-start``
     - ``test-top-x-start`` on the netlist, 612,000 cycles in about 4 CPU minutes
     - every control output known in every cycle from the first one after reset, a write set up in that cycle, the record of one QPSK burst word for word

We run the modes test at 4,800 baud because it is the shortest top-level test whose records carry soft values in more than one mode: one OK record of each mode in 13,900 samples. ``test-top-no-uw`` is about 2,400 samples shorter and has two modes, but its NO_UW records hold only the header, so the loops, the soft values and their packing would go unchecked.

The control outputs are ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``m_axis_tlast_o``, ``pready_o``, ``pslverr_o`` and ``irq_o``. The testbench asserts that each of them is 0 or 1 in every cycle after reset (``control_known_a``), in every top-level test and in both netlist runs. The stream checker requires ``m_axis_tdata_o`` to be known while ``m_axis_tvalid_o`` is high, and ``apb_known_a`` requires ``prdata_o`` to be known in an access phase. The specification sets no minimum reset width, so ``test-top-x-start`` holds ``rst_ni`` low over the first five rising edges, as every top-level test begins.

For the netlist the testbench is compiled with ``CBD_GATE_LEVEL``, which instantiates the block without the configuration parameter. The netlist has no parameters and was built from the default configuration. The testbench reads no signal inside the block by hierarchical name (the activity dump of ``make power`` names only the instance), so a later check that does must be left out under the define. The netlist runs do not check:

- the concurrent assertions at the end of each RTL module, which synthesis drops, so only the testbench's port assertions, the stream checkers and the model comparison run;
- timing, since there is no delay annotation and no clock tree, and the clock gates are zero-delay cell models;
- the reduced builds, which are not synthesized, and the other top-level tests.

We checked that the known-output check can fail. In a copy of the netlist whose record unit has the asynchronous reset of one word-count flop tied off (a deliberate test bug), ``m_axis_tvalid_o`` is unknown, and ``gatesim-x-start`` fails in reset and with ``control_known_a`` from the first cycle after it.

Power
-----

``make power`` checks the idle power requirement: with an empty band the block draws at most 20% of its 32-burst power. Both cases have the band arriving at the nominal 76.8 ksps (833 cycles per sample). The target takes the netlist of ``make synth`` with the SRAM macros and reports OpenSTA's power at the typical corner (1.20 V, 25 C) with the clock at 64 MHz and no parasitics.

The netlist runs in the testbench of ``make gatesim``. Given ``+VCD`` the testbench dumps the pins of every cell and macro over a window of samples (see ``tb_cbd_top.sv``), and OpenSTA reads each dump with ``read_vcd``. Every pin of the netlist therefore carries the activity of its own simulation, and none is propagated or mapped.

=================================  ======================  ===============================================================
Case                               Test                    Window
=================================  ======================  ===============================================================
32-burst load                      ``test-top-capacity``   256 samples from 1,024 samples after the first BUSY poll with
                                                           all 32 contexts busy
empty band                         ``test-top-capacity``   samples 1,024 to 2,943, before the first burst starts
empty band near the scanner rate   ``test-top-noise``      samples 1,024 to 2,943, before the first burst starts
=================================  ======================  ===============================================================

The empty band is held to the limit. Its window starts after the scanner has filled its moving sums. The noise test feeds samples near the scanner rate (64 to 104 cycles per sample, about thirteen times the nominal rate), where the scanner works about half of the time, so that run is reported beside the others as a stress figure and is not held to the limit.

No window holds a record, so each run goes on past its window until a record has been sent and matched with the model, and fails on any error before it. Such a run does not pass its test. The noise test's check of the closed domains reads nets that the netlist does not keep, so the netlist runs report it as not run.

=================================  ==========  ==========  ===========  ===============================
Case                               Cycles      Power (mW)  Of the load  First record matched, at sample
=================================  ==========  ==========  ===========  ===============================
32-burst load                      213,248     15.96       100%         7,105 (NO_UW)
empty band                         1,599,360   1.77        11.1%        7,105 (NO_UW)
empty band near the scanner rate   160,546     4.35        27.2%        11,923 (OK)
=================================  ==========  ==========  ===========  ===============================

These are the figures of ``make power`` on the netlist with the allocator's screen table, which took 51 minutes of wall time on one core of a loaded machine. Before it, the three netlist runs took 47 CPU minutes together (about 21 for each run of the capacity test and 5 for the noise test), and 57 minutes of wall time at ``-j3`` on a shared machine with a load average of 23 to 36 on 8 cores. OpenSTA took 3 to 13 CPU minutes for each dump.

The netlist has no clock tree, so the clock port and each clock gate drive their whole domain from one pin, with transitions of several nanoseconds. OpenSTA caps the activity of a pin at the inverse of its transition, which would hold the clock far below its rate. The clock pins of every cell and macro are therefore given a transition of 0.2 ns, as a built tree would have. The target fails when a run lacks the opening, closing or stop line of its dump, shows an error, or has no record matched after the dump opened, when any pin lacks activity from the dump or sits at the cap of its transition, when the report lacks a group row or the breakdown by unit, when the units do not add up to the total within 1%, or when the ratio is above 20%.

The simulation has zero delay, so glitches are missing from the combinational power. Closing a dump sets every net unknown, which OpenSTA counts as half a transition on each pin. That adds at most 150 transitions per second to a pin in the load window and is left in. The dumps are large (11.2 GB for the load, 5.0 GB for the empty band and 2.1 GB for the stress case), so the build folder needs about 20 GB.

The dumps take a functional model of the clock gate cell (``dv/models/sg13g2_slgcp_1.sv``), because the nets inside the PDK's model toggle with the clock in each of the 750 gate cells of the netlist. The comparison below ran on the netlist before the allocator's 48 screen slots got their gates, when it held 702, and was not run again. ``make power-gate-model`` runs the noise test on the netlist twice over two scanner frames (samples 1,024 to 1,279, 21,530 cycles), once with each model, and compares the four pins (``CLK``, ``GATE``, ``SCE``, ``GCLK``) of every gate cell cycle by cycle. No pin differs in any cycle. The scanner engine works in this window, and its gates passed 11,344 (``engine``), 9,244 (``fft``) and 2,102 (``bins``) clock edges. Only 11 of the 702 gates pass an edge in the window, so the pipeline gates are compared only while closed. Both runs went on to the test's first record, which matched the model. The two runs and the comparison took 15 CPU minutes. We checked that the comparison can fail: in a copy of the functional dump with one value of the ``fft`` gate's ``GCLK`` flipped, it reports that pin in one cycle.
