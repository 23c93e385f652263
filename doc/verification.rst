Verification plan
=================

The block is checked against one bit-exact, fixed-point C reference model that is written from ``interface.rst`` and ``architecture.rst`` by engineers who do not read the RTL. The SystemVerilog testbench feeds the same samples and register writes to the DUT and to the model over DPI and compares every record word for word. A C channel generator makes the input. Where the RTL and the model disagree, the specification decides which one is fixed.

Unit testbenches exist only for the hardest units (scanner, back stage) and for units whose corner cases are hard to reach from the ports (allocator, scheduler, registers, record unit). Everything else is checked at the top level.

Reference model
---------------

The model (``dv/model``) is transaction-level. It takes the sample stream and the register writes, and gives the records and the counters. Two inputs depend on cycle timing and come from the testbench with a stamp, the number of samples accepted before the cycle in question:

- every APB write, with a flag for a write in the cycle of a frame tick;
- every record release (the cycle the record's last word is accepted).

With those, the choice of context, every header field except catch-up samples, and every soft value are fixed by the sample stream. Catch-up samples depend on the scheduling of the whole pipeline and are checked against a bound. Late frames and overruns are not modelled. The tests that provoke them check the status and counters directly.

The demodulation chain of one context (``cbd_model_demod.c``) has an interface of its own. The curve runs and the back-end unit testbench use it without the scanner and the allocator.

Channel generator
-----------------

The generator (``dv/channel``) makes the complex stream at 76.8 ksps, quantized to 12 bits with rounding and saturation, as the sum of AWGN, any number of bursts and any number of CW tones. Bursts follow the customer's waveform (128 carrier symbols, 32 alternating, 32 UW, the payload with a 16-symbol pilot block after every 256 data symbols, RRC with roll-off 0.35 truncated to 8 symbols on each side).

- Symbol s of a burst is centred at ``start + timing offset + s * sps * (1 + ppm * 1e-6)`` samples. OQPSK Q is half a symbol later.
- The carrier phase is ``phi0 + 2 pi (f0 t + r t^2 / 2)`` plus any phase steps, with t from the centre of symbol 0. Phase steps and a stop symbol act from the first sample at or after that symbol's centre.
- With noise sigma (complex rms in LSB), a burst's amplitude is ``sigma * sqrt(Es/N0 / sps)``, so unit symbols have mean power A^2.
- Seeds are names, hashed with FNV-1a. Noise and payload bits come from separate streams, so adding a burst does not change the noise.

Its self-test (``make chan-selftest``) recovers every symbol of noise-free bursts of each mode and rate with a matched filter of its own, and checks powers, Es/N0, the OQPSK offset, CW tones and the quantizer.

Tests
-----

Each test is a make target in ``make test`` unless it is marked as a longer run.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Target
     - Checks
     - Cover points and targets
   * - ``chan-selftest``
     - channel generator against its own matched filter and power estimates
     - every mode and rate, CW, stop symbol
   * - ``test-sram``
     - RAM wrappers: read latency, hold, read during write, random start state
     - every macro shape, in flops and macro models
   * - ``model-test``
     - model self-checks: tones, noise only, 32 carriers on and between bins, a 33rd burst, release rule, registers
     - detections per burst at 6 and 20 dB
   * - ``model-decode``
     - model decodes one high-SNR burst of every mode and rate to the transmitted bits
     - six mode and rate pairs
   * - ``test-ring``
     - lookback straddling the wrap, back-to-back input, reads racing the write, two clients, lapped flag
     - read at the write count, both clients waiting
   * - ``test-scanner``
     - tones on and between bins, noise only, learning period
     - peak, no peak, interpolation
   * - ``test-scanner-model``
     - FFT output, moving sums, floor, peaks and tones bin by bin against the model
     - single tones, band edge, noise, adjacent-bin tones, 32 carriers, modulated 4,800-baud burst, steady CW
   * - ``test-allocator``
     - 33rd burst, preamble lines, tone on a busy context's line, 32 carriers, allocation enable mid-carrier, out of band, segment commit, release order and rule, expiry
     - every tone state and transition
   * - ``formal-allocator``
     - ownership proof on a 4-context build
     - one owner per context, free and busy disjoint, release after record
   * - ``test-regs``
     - every register, reset values, PSLVERR cases, W1C, counters, shadow and commit, tick snapshot, first cycle after reset
     - every PSLVERR case
   * - ``test-scheduler``
     - one token in flight, round-robin, token order, lapped fetch, catch-up
     - void job, abort
   * - ``test-front``
     - DDS, mixer and decimator against the spec's formulas, frequency update at the job boundary, init clearing state
     - random words, void job
   * - ``test-back``
     - decisions, frequency estimate and gain on synthesized waveforms, context isolation
     - every mode and rate
   * - ``test-back-model``
     - back stage symbol for symbol against the model
     - offsets to +-14 kHz after the coarse estimate, ramp, timing and rate offset, phase 0 to 360 degrees, OQPSK at 45 degrees, phase step
   * - ``test-frame-sync``
     - UW at four rotations, NO_UW, slips, LOST, OK, Es/N0, one finish
     - every status
   * - ``test-record``
     - header and soft packing, tlast, back-pressure, completion order, two finishes
     - BPSK and QPSK packing
   * - ``test-top-*``
     - top level against the model: each mode and rate, moderate Eb/N0 with offsets, LOST, NO_UW, back-pressure, registers, reset in traffic, register writes in flight, long burst, drops, noise with bursts
     - records, counters and invariants
   * - ``curves-quick``, ``curves``
     - BER, acquisition, frequency error and phase variance on the model against SciPy's theory
     - BER within 1.0 dB (1.5 dB OQPSK) at 1e-3, lock at 6 dB of 99%, frequency variance within 2 times the bound, phase variance within 1.5 times the linear loop

Invariants
----------

At quiescence the testbench checks that detections equal records plus drops plus busy contexts, that no record arrives without an allocation, and that every counter equals the model's. The RTL carries the same invariants as assertions, and the allocator's ownership properties are also proved.
