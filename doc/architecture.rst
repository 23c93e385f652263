Centralia-BDM architecture
==========================

Centralia-BDM writes every input sample into a ring of 8,192 samples, runs a 256-point FFT band scanner over the ring every 128 samples, and turns each confirmed new carrier into a burst context. All busy contexts share one demodulation pipeline. It processes jobs of 64 input samples, one context at a time, and keeps each context's state in SRAM between jobs. Each burst ends in one record on the output stream.

This note fixes the units and what passes between them, and the arithmetic of every stage to the bit. The C reference model is written from it, so where the RTL and the model disagree, this note decides.

.. code-block:: text

   s_axis -> sample ring (8192 x 24) -> band scanner -> peaks -> allocator -> init tokens
                  |   ^                                              |
                  |   +-- read port: scanner frames, job fetch       | busy, release
                  v                                                  v
              scheduler -> jobs -> front -> back -> frame sync -> record unit -> m_axis
              pointers,          DDS mix    MF, Farrow  UW, pilots   record SRAM,
              overrun            dec-by-4   loops       Es/N0, end   header, release
   APB4 -> registers (segments, thresholds, gains, counters, interrupt)   idle control

Units
-----

=====================  ==============================================================  =========================================
Unit                   Job                                                             Memory
=====================  ==============================================================  =========================================
``cbd_sample_ring``    input stream, 64-bit sample count, ring write, read arbiter      ring 8192 x 24 (1P 8192x32 macro)
``cbd_scanner``        Hann window, FFT, bin power, moving sum, floor, peak tests       FFT work 256 x 32, history 1024 x 32, sums 256 x 74
``cbd_allocator``      segment lookup, tone table, confirmation, contexts, release     flops (48-entry tone table)
``cbd_scheduler``      read pointers, job issue, live edge, overrun, fetch             flops
``cbd_front``          DDS, mixer, decimate-by-4                                       decimator history 1024 x 32 (2P)
``cbd_back``           matched filter, estimates, Farrow, timing and carrier loops     MF history, loop state
``cbd_frame_sync``     UW search, Es/N0, pilots, end of burst, soft values             correlation window, counters
``cbd_record_out``     record SRAM, header, output stream, release                     32 x 2048 x 8 bits
``cbd_regs``           APB4 registers, counters, interrupt                             flops
``cbd_idle_ctrl``      clock gates of the scheduler, front, back, frame sync, record   none
=====================  ==============================================================  =========================================

``cbd_back`` keeps the context state, the state RAM and the job sequence. Its loop datapath ``cbd_back_datapath`` holds ``cbd_matched_filter``, ``cbd_timing``, ``cbd_carrier`` and the two multipliers they share, and ``cbd_carrier_estimate`` forms the frequency, phase, amplitude and timing estimates at the end of a job for ``cbd_carrier``. The correlator of ``cbd_frame_sync`` is ``cbd_sync_correlator``. Shared arithmetic sits in ``cbd_cordic``, ``cbd_divider`` and ``cbd_log2``.

Every unit takes ``cbd_pkg::cfg_t`` and the token, request and response structs of ``cbd_pkg`` as type parameters. The shipped builds differ only in ``enable_qpsk`` and ``enable_esn0``, chosen by the defines ``CBD_NO_QPSK`` and ``CBD_NO_ESN0``.

Conventions
-----------

- ``x >>> n`` is an arithmetic right shift (floor). ``rnd(x, n)`` is ``(x + 2^(n-1)) >>> n``.
- ``sat(x, w)`` clamps to the range of a w-bit two's complement number.
- Phases and angles are fractions of a turn. A DDS word of 2^32 is 76.8 kHz, and a tone in 1/256 bin is a DDS word of ``tone << 16``.
- Constant tables are in ``rtl/cbd_tables_pkg.sv`` and ``dv/model/cbd_tables.h``. Both are written by ``scripts/gen_tables.py`` and are not edited by hand.

Burst waveform
--------------

A burst is 128 carrier symbols, 32 alternating symbols, a 32-symbol unique word and up to 2,048 data symbols, shaped by a root-raised-cosine filter with roll-off 0.35. A 16-symbol pilot block follows every 256 data symbols, except after the last, so a burst is at most 2,352 symbols long. The payload length counts data symbols only.

- s0 is 1 for BPSK and (1 + j)/sqrt(2) for QPSK and OQPSK. Carrier symbols are s0.
- Alternating symbol i (from 0) is ``s0 * (-1)^(i+1)`` for BPSK and QPSK. For OQPSK only I alternates, ``((-1)^(i+1) + j)/sqrt(2)``, while Q stays at +1. With both parts alternating half a symbol apart, an OQPSK preamble would be a single tone at Rs/2, which carries no timing information that the carrier phase cannot absorb.
- UW bit b maps to ``s0 * (1 - 2 b)``, bit 31 of ``UW`` first. Pilot bit b maps the same way, bit 15 of ``PILOT`` first.
- Data bits map to ``1 - 2 b`` for BPSK, and in pairs (first bit on I) to ``((1 - 2 bI) + j (1 - 2 bQ))/sqrt(2)`` for QPSK and OQPSK. OQPSK delays Q by half a symbol throughout the burst.
- Payloads are assumed scrambled. A long constant run of data, like an unbalanced pilot pattern, shows a spectral line that the scanner can take for a new carrier.

Sample ring
-----------

Sample n (the count) is written at address ``n mod 8192``. The write has priority in every cycle. The read port serves the scanner and the job fetch, alternating when both wait. The response flags ``lapped`` when the sample index n is below the write count minus 8,192 at the time of the read.

Neither client asks for a sample at or above the write count. The scanner reads frame f only after its tick, and the scheduler issues a job only once its last sample is written. The arbiter therefore takes a request without comparing its index with the count, and two assertions of ``cbd_sample_ring`` (``scan_request_written_a`` and ``fetch_request_written_a``) check the clients instead. A request for the newest sample can still meet that sample's RAM write, and it then waits for the port like any other read.

Band scanner
------------

Frame f covers samples 128 f to 128 f + 255. The cycle in which sample 128 f + 255 is written is the tick of frame f. The scanner processes frame f after its tick when the scanner enable was set at the tick. The settings used for frame f are those in the registers at the tick (a write in the tick cycle itself is not seen).

If frame f has not started processing by the tick of frame f + 1, the scanner skips every frame up to the newest ticked one, counts one late event and restarts its learning period. A frame that starts in the cycle of the next tick is not late. This can only happen above the guaranteed scanner rate, which depends on the number of demodulating contexts (see ``interface.rst``). Each allocation holds the allocator in its lookup step while its init token waits for the scheduler and the front, and the peak FIFO of four entries then stops the bin pass behind it. A tick with the scanner enable clear also restarts the learning period, and a frame still pending at that tick counts as late. A frame that has started is processed to its end.

Window and FFT
~~~~~~~~~~~~~~

For n = 0 to 255 the windowed sample is ``xw = rnd(x * HANN[n], 13)`` for I and Q, which fits in 16 bits. It is written to FFT RAM address ``bitrev8(n)``.

The FFT is decimation in time, in place, 8 stages of 128 butterflies. In stage s (0 to 7) with half span h = 2^s, the butterfly joins addresses a and b = a + h, where a runs over the addresses with bit s clear. Its twiddle index is ``m = (a mod h) << (7 - s)``, and with C = ``TWIDDLE_COS[m]`` and S = ``TWIDDLE_SIN[m]``:

.. code-block:: text

   tr = rnd(br * C + bi * S, 15)
   ti = rnd(bi * C - br * S, 15)
   a' = ((ar + tr) >>> 1, (ai + ti) >>> 1)
   b' = ((ar - tr) >>> 1, (ai - ti) >>> 1)

Every value stays within 16 bits. Bin k of the result is ``X[k]`` at address k, for a complex tone at ``k * 300`` Hz (k below 128) or ``(k - 256) * 300`` Hz.

Power, moving sum and floor
~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Bin power is ``P = Xr^2 + Xi^2``, unsigned 32 bits.
- The moving sum ``S[k]`` is the sum of the last four processed frames' powers, 34 bits. After reset, a late frame or a scanner restart the history is empty, and missing frames count as zero.
- The learning count L counts processed frames since that restart, saturating at 255. The frame being processed has L = 0 for the first frame. The hot counts are cleared with the history. A restart does not clear the floor.
- The floor ``F[k]`` is unsigned 34 bits. It follows a target ``T[k]``. While L is below the learning frames setting or below 4, T is the five-bin sum ``(S[k-2] + 2 S[k-1] + 2 S[k] + 2 S[k+1] + S[k+2]) >> 3`` (neighbours modulo 256, 37 bits before the shift) held to at most ``2 S[k]``. From then on T is ``S[k]``. In the frame with L = 3 the floor is loaded with ``T[k]``. In later frames it is updated after the peak tests of that frame, as below, and the tests of a frame always use the floor from before its update.

Peak tests
~~~~~~~~~~

With alpha and beta as unsigned Q4.4 and neighbours taken modulo 256, bin k is a peak when L is at least the learning frames setting (and at least 4) and all of these hold:

- ``16 * S[k] > alpha * F[k]`` (the alpha test);
- ``S[k] > S[k-1]`` and ``S[k] >= S[k+1]`` (largest within one bin);
- ``16 * S[k] > beta * min(S[k-1], E(k-2, k-3, k-4))`` and ``16 * S[k] > beta * min(S[k+1], E(k+2, k+3, k+4))`` (shoulders).

The far shoulder ``E(a, b, c)`` is ``S[a]``, unless bin b is a local maximum stronger than bin k (``S[b] > S[k]``, ``S[b] >= S[a]`` and ``S[b] >= S[c]``). It is then ``max(S[a] - (S[b] >> 3) - (S[b] >> 4), S[a] >> 2)``.

A shoulder is the lower of a near and a far bin, because a windowed carrier midway between two bins fills both of its nearest bins. A carrier 900 Hz (three bins) from a stronger neighbour finds the neighbour's skirt in its far bin while its own leakage fills the near bin. With a neighbour of twice its power and about the same offset from its bin centre, both bins hold about a third of S[k], and a test on ``min(S[k-1], S[k-2])`` fails in many frames of the carrier. The far bin is therefore reduced by 3/16 of the neighbour's bin, which holds most of the skirt, but only when that bin is a local maximum above S[k], as a carrier's peak bin is, and never below a quarter of its own value, so that a bin between two strong tones keeps a shoulder. For the Hann window and exact 900 Hz spacing, a carrier beside neighbours of up to twice its power, on one side or both, has S[k] at least 4 times its shoulder at every offset (4.7 with neighbours of exactly twice its power), against 2.9 with the plain far bin. The carrier's own leakage into the bin three away is below 0.1% of S[k], so a lone carrier is tested as before.

A noise bin is changed only in frames in which the bin three away is a local maximum stronger than it, which leaves the noise peak rate as it was (``scanner-noise``). On the falling edge of a data spectrum, where a burst's preamble lines also lie, the bin three away towards the centre of the spectrum is often such a maximum, so these bins pass somewhat more often than with the plain far bin. Modulated data fluctuates like noise from frame to frame and can pass these tests now and then. The allocator screens the weak peaks within reach of a confirmed burst (see Allocator), which keeps these out of the tone table.

Floor freeze and update
~~~~~~~~~~~~~~~~~~~~~~~

For every bin, ``near[k]`` is true when any bin within k - 2 to k + 2 passes the alpha test in this frame. In frames with L below 4 the alpha test and near are false and H is set to 0. The hot count ``H[k]`` (6 bits) becomes ``min(H[k] + 1, 63)`` when near and 0 otherwise. From L = 4 on, the floor is updated with ``F = F + ((T - F) >>> shift)``, using the floor shift setting and a signed difference, unless near is true and the new H is at most the freeze setting. A floor therefore stays frozen for at most the freeze setting (default 48 frames, the carrier, preamble and moving-sum tail of a 2,400-baud burst), so a steady interferer sinks into its own floor.

We learn the floor from five bins because a single bin's moving sum of noise spreads too widely. Loaded from one four-frame sum, a floor could start at a third of the noise power, pass its own alpha test on noise, freeze itself and give false peaks for tens of frames after learning. The five-bin target spreads much less at the end of learning, close to the steady state. It also rises less while a new carrier builds up in its moving sum, so the floor under a carrier that appears during learning still freezes near the noise level. The floor is per bin again once the peak tests start, so a sloped noise spectrum is followed bin by bin in the steady state.

The limit of ``2 S[k]`` keeps a strong tone that is on during learning out of its neighbours' floors. Without it, the Hann leakage of a tone at level Pc puts about 0.19 Pc into the five-bin sum two bins away and Pc/32 three bins away, where the bins' own sums hold only noise. After learning such a floor decays by 1/16 a frame towards a sum that already holds any new carrier there, so a new carrier 900 Hz from a tone 20 dB stronger failed its alpha test in every frame and was never detected. With the limit a floor learns at most twice its own sum, and a tone present at L = 3 still sinks into the floor of its own bin.

We also tried a floor learnt in time alone (loaded with S at L = 3, then updated towards S with a step of ``floor(log2(L - 2))``, capped at the floor shift). It keeps the tone out of the neighbours' floors as well, but gives 0.0118 peaks per frame on noise after learning, five times the five-bin figure.

The figures below come from ``make scanner-noise`` (noise alone at the level of the scanner's unit test, default settings), run on the model with each learning rule.

===================================================  ===============  ===============  ====================
Noise only, 4,000 runs                               single-sum load  five-bin target  five-bin, at most 2 S
===================================================  ===============  ===============  ====================
peaks per frame, 18 frames after 16 learning frames  0.0239           0.0024           0.0034
runs with a peak in those 18 frames                  22.1%            2.4%             3.5%
peaks per frame from frame 200 (20 long runs)        0.0014           0.0014           0.0014
===================================================  ===============  ===============  ====================

The steady state is not changed, and at its rate about one run in 30 still sees a peak in 18 frames. Such peaks are single sightings, which the allocator's confirmation rule absorbs.

``make scanner-neighbour`` runs a carrier at Eb/N0 of 6 dB that starts at L = 16 beside a tone that was on from the start: 900 Hz from a bin-centred tone 10 dB and 20 dB stronger, and 1,200 Hz from a tone 20 dB stronger midway between bins, 10 trials each. It also runs the carrier segment of a BPSK burst beside QPSK carrier segments of twice its power 900 Hz below, above or on both sides, all at the same offset from their bin centres between -0.5 and 0.5 bin, at 15 dB and 6 dB, 100 trials each. The carrier's bin must be a peak in at least C = 10 frames. Beside the tones the fewest are 13, 13 and 15 frames with the limit, and none with the plain five-bin target. Beside the neighbours of twice the power the fewest are 11 frames, and with the plain far bin 43 of these 138 cases fail, worst with the carrier 0.1 to 0.15 bin off its bin centre towards a neighbour. Two tones 20 dB above that carrier, at bins 39.55 and 46.45, give no peak at bins 41 to 45 in 40 trials of 196 frames, which needs the floor of the far shoulder at a quarter of its bin.

Interpolation
~~~~~~~~~~~~~

For a peak at bin k, ``N = S[k+1] - S[k-1]`` and ``D = 2 * (2 S[k] - S[k-1] - S[k+1])``. D is positive and the magnitude of N is at most D / 2. A sequential restoring divider forms ``q = floor(|N| * 256 / D)`` in 9 bits, and the offset is ``delta = q`` or ``-q`` with the sign of N. The peak's tone is ``ks * 256 + delta`` in 1/256 bin, taken modulo 2^16, where ks is k as a signed bin (k - 256 for k of 128 or more), so 1 unit is 1.171875 Hz. Parabolic interpolation on Hann-windowed power is biased by up to 0.115 bin between bins. That is well inside the range of the data-aided estimate (0.47 bin at 2,400 baud).

Peaks leave through a FIFO in bin order 0 to 255 with the tone, ``S[k]`` and the frame index. A frame marker with the frame index goes ahead of each processed frame's peaks, also when there are none. The scanner waits when the FIFO is full, so no peak is lost.

Allocator
---------

The tone table holds 48 entries in flops, compared in parallel with every peak, and the screen table 48 screens, also in flops and compared in parallel. An entry is free or holds a tone in one of four states:

==========  ====================================================
State       Meaning
==========  ====================================================
PENDING     new tone, waiting for confirmation
TRACKED     confirmed tone that owns a context
DROPPED     confirmed tone that found no free context
IGNORED     tone seen first while allocation was disabled, or confirmed while disabled or out of band
==========  ====================================================

When a release is applied, a TRACKED entry that names the released context becomes DROPPED and keeps its tone until it ages out, so a tone that outlives its burst still merges and is not allocated again. Each entry holds the tone and the S of its strongest sighting while pending, the frames of its first and last sighting, its sighting count n (frames in which it took at least one peak while pending, 5 bits, saturating at 31), its C, its start estimate, its rate, whether it has reached C sightings and, when tracked, its context. Context ownership (the busy set) is separate from the table. A tracked entry can age out while its context stays busy.

A screen is loaded when a tone is sighted C times (Peaks, step 5) and lasts to the end frame E of the burst that its segment describes, whatever becomes of the tone's entry or context. It holds the tone and S of the entry after that sighting, a rate and E. Its reach R is 2,816 (3,300 Hz, 11/16 of the symbol rate) at 4,800 baud and 1,408 (1,650 Hz) at 2,400 baud.

Frame marker
~~~~~~~~~~~~

When the marker of frame f arrives, in this order:

1. Releases are applied, following the release rule of ``interface.rst``. A released context leaves the busy set.
2. TRACKED entries with ``f - last > 6`` and other entries with ``f - last > 2`` are freed. A freed PENDING entry counts as expired. Screens with ``f > E`` are freed.
3. The settings are taken from the snapshot at the tick of frame f: allocation enable, merge radius, guard, the active segment table and every per-burst setting.

Peaks
~~~~~

Each peak of frame f is handled in bin order:

1. The peak counter increments.
2. Segment lookup: the lowest enabled segment with ``low <= tone <= high``. With none, the out-of-band counter increments and the peak is dropped.
3. Screen: the peak is dropped when any screen has ``|tone - tone_s| <= R_s`` and ``4 S < S_s``, where tone_s, S_s and R_s are that screen's tone, S and reach, and S is the peak's 34-bit moving sum. The difference is that of the signed tones, without wrap, as in the merge. Screens loaded by earlier peaks of the same frame apply at once. A screened peak sets the last sighting of the entry that step 4 would pick for it to f, and does nothing else: it gives no sighting, changes no tone or S, confirms nothing and starts no entry. No counter but the peak counter counts it.
4. Merge: the lowest-numbered non-free entry with ``|tone - entry.tone| <= radius`` (the difference of the signed tones, without wrap) takes the peak. Its last sighting becomes f and the merge counter increments. While the entry is PENDING, or IGNORED and short of C sightings, n increments if its last sighting was before f (so an entry counts one sighting a frame, and none after a screened peak of the same frame), and a merged peak with a larger S than the entry's replaces the entry's tone and S. Otherwise the entry's tone is not changed. The first sighting can come from a few samples of carrier at the end of a frame and give a poor tone, and the strongest sighting before confirmation gives the coarse DDS word.
5. Confirmation: a PENDING entry is confirmed by the peak that brings n to C, provided ``f - first < 24``. An IGNORED entry short of C sightings loads a screen in the same way and stays IGNORED, with no counter. C is set at the first sighting. An entry in a 2,400-baud segment has C = 16. An entry in a 4,800-baud segment has C = 14 when an enabled 2,400-baud segment lies within ``1024 + radius`` of its tone (``low - 1024 - radius <= tone <= high + 1024 + radius``, 1,200 Hz plus the merge radius), and C = 10 otherwise. An entry that has not reached C sightings by ``f - first = 23`` is not confirmed later. It stays PENDING and keeps taking its peaks until it ages out, when it counts as expired. On confirmation the segment lookup is repeated with the entry's tone, and that segment gives mode, rate and payload length. The entry then loads a screen into the lowest free screen, with the segment's rate and ``E = first + ceil(sps L / 128) + 6`` for its samples per symbol (16 at 4,800 baud, 32 at 2,400) and ``L = 192 + P + 16 floor((P - 1) / 256)`` symbols for its payload length P. E covers the burst's carrier, preamble, UW, payload and pilot blocks from the first sighting, and six frames for the start of the burst within the first sighting's frame and the tail of the four-frame sum. When the tone has left every segment, the screen takes the entry's own rate and P = 2,048. With no free screen, none is loaded, and the entry counts as having reached C sightings all the same. If allocation is disabled or the tone is now out of band, the entry becomes IGNORED and the ignored counter increments. Otherwise the detection counter increments, and the lowest free context is assigned (TRACKED, init token sent) or, with none free, the entry becomes DROPPED and the drop counter increments.
6. A peak that merges with no entry is a new tone. It takes the lowest free entry as PENDING with n = 1, or as IGNORED (and counted) when allocation is disabled. Its start estimate is ``128 (f - 3) - guard`` and its rate is its segment's. With the table full the tone-full counter increments and the peak is dropped.

Confirmation replaces any merge rule around f +- Rs/2. The alternating preamble of a burst shows lines at f +- Rs/2 for at most ``(32 sps + 640) / 128`` frames, 9 at 4,800 baud and 13 at 2,400 baud, so each C is one more than the longest line that can fall in the entry's segment. A 2,400-baud line lies 1,200 Hz from its carrier and can fall in a neighbouring 4,800-baud segment, which is why such entries near a 2,400-baud segment need 14. At 2,400 baud C is 16, which also leaves room for the RRC tails. A noise peak or a fluctuation of a data spectrum would need C sightings with no gap of more than two frames. A real carrier lasts 128 symbols (16 frames at 4,800 baud, 32 at 2,400) and shows in the moving sum for three frames more. A dropped burst's lines expire unconfirmed, so one dropped burst counts one drop.

The count alone does not keep a burst's own spectrum out. Right after the preamble, the bins beside a line hold the falling edge of the burst's data spectrum, which passes the peak tests now and then, so one to three edge peaks can complete the line's entry. After a burst's own entry has aged out, its data spectrum, or its carrier after a gap of three frames, can also be sighted C times on its own. Such a context would demodulate the burst off its carrier, and some position in the payload can pass the UW test, so a record of a carrier never sent could end OK. The screen keeps these peaks out of the table for as long as the burst lasts, whether the burst got a context, was dropped or was ignored, and whatever its record:

- A burst's preamble lines and data spectrum lie within 0.675 Rs of its carrier, and each of their peaks holds a small part of its power, because a 32-symbol line shows in a four-frame sum for only a few frames and the data spectrum spreads over about 22 bins at 4,800 baud and 11 at 2,400. In traces of ``model-lone-bursts`` on the model without the screen (the trace code is not in the repository), the sightings of the extra entries of single bursts lay at a median of 0.11 (lines) to 0.22 (data spectrum) of the carrier's S, and at most 0.52.
- In traces of ``model-capacity-close`` in the same way (grid and comb, starts within 2 and 6 frames, 101 seeds each), the sightings of real carriers before their confirmation never fell below 0.348 of the S of a confirmed entry within reach, and 0.39 in the comb, where a BPSK carrier lies beside carriers of twice its power. A threshold of a half would cut 8% to 13% of those sightings, and one of an eighth left 10 of 54 extra entries with C sightings.
- The screen is kept apart from the tone's entry, which merges its own carrier for as long as it is seen and ages out by its last sighting, so a steady tone is never allocated again, and a later burst on the same tone, or one after a carrier that stopped early, starts an entry of its own when its S is a quarter of the first one's or more. A TRACKED entry ages out only after six frames without a sighting, so a carrier hidden for three to six frames right after its confirmation, as by a neighbour's data spectrum, is not confirmed a second time.
- A carrier on another burst's preamble line beats with the line in its own bin, so its S can fall under the screen for a few frames. The screened peaks keep its PENDING entry from ageing, so it keeps the sightings it has.

The screen has these limits:

- A burst that starts within reach of a confirmed one with less than a quarter of its S is screened until E, and is not detected if it has ended by then. At the same rate its carrier lies in the other burst's band, where the first review of the rule found it could not be demodulated (K4 in ``design_review.rst``). The reach also covers a 2,400-baud burst up to 3,300 Hz from a 4,800-baud one, partly outside the other's band.
- A carrier below about a third of a confirmed neighbour's S that starts well after the neighbour's confirmation loses the frames of its four-frame sum's rise and fall to the screen. With C = 14 it is then never confirmed, and with C = 10 it can miss C (K3, K18).
- E comes from the segment table and the first sighting. A burst longer than its segment's payload length is unscreened after E, and an entry whose first sighting came before its own carrier (a burst that merged into another burst's line entry) ends its screen early by as much.
- With more than 48 screens due at once, a later confirmation loads none, and its burst's own lines and data spectrum are unscreened. That needs 48 tones sighted C times within one burst's length, well beyond the 32 contexts.

A real burst at the power of a confirmed one or above, on its preamble line, gets one detection and one record (``model-busy-line``, below), but when it starts after the line's own entry it takes that entry's first sighting and start estimate, which can lie about 90 symbols before its carrier.

C comes from the segments at the first sighting. A 4,800-baud carrier whose first, poorly placed tone falls in a 2,400-baud segment, or whose segment changes rate by a commit before its confirmation, needs 16 sightings, which a carrier hidden in some frames can miss.

We count sightings rather than wait for a sighting C frames after the first, because in a crowded band the neighbours' preamble lines can hide a 4,800-baud carrier in the last frames before its preamble. With 32 bursts starting within three frames, one carrier of the seed of ``test-top-capacity-close`` was seen in 10 frames in a row and then never again, so a rule on ``f - first`` lost it. The limit of 24 frames on ``f - first`` bounds the backlog at allocation (see the cycle budget).

``make model-capacity-close`` runs 32 bursts at 4,800 baud, 900 Hz or more apart, through the whole model and counts the runs in which every burst gets exactly one record, with no drop. The variables ``CAPACITY_SEEDS``, ``CAPACITY_SPREAD``, ``CAPACITY_SEED`` and ``CAPACITY_LAYOUT`` set the number of further seeds, the frames over which the starts are spread, the seed name and the layout. The grid spreads the carriers evenly over +-14 kHz in four segments of BPSK, QPSK, OQPSK and BPSK at 10 dB. ``make model-capacity-spread`` runs the grid with the starts over six frames on 201 seeds. ``make model-capacity-two-frames`` runs the comb on 201 seeds: carrier i at -13,842.4 + 900 i Hz, four segments of 7,650 Hz from -15,300 Hz (BPSK, QPSK, OQPSK and BPSK, with payloads of 4, 2, 3 and 1 to 4 symbols, the last drawn per run), the centre of every first symbol between samples 650 and 906, Eb/N0 of 15 dB, four learning frames and no guard. In the comb the BPSK carriers beside the QPSK and OQPSK segments lie three bins from a carrier of twice their power, and the one at 7,757.6 Hz lies 0.14 bin below the centre of bin 26, so it is a peak only through the far shoulder of the peak tests.

=============================================================  =======================  ==========  ==========
Layout, starts spread over, seeds                              runs passing             two         lost
                                                                                        records
=============================================================  =======================  ==========  ==========
grid, 3 frames, ``top_capacity_close`` and 20 more             21 of 21                 0           0
grid, 3 frames, ``top_capacity_close`` and 200 more            201 of 201               0           0
grid, 6 frames, ``top_capacity`` and 200 more                  201 of 201               0           0
comb, 2 frames, ``top_capacity_two_frames`` and 200 more       201 of 201               0           0
grid, 2, 4 and 6 frames, ``capacity_grid_extra`` and 400 more  401, 400, 397 of 401     0, 1, 2     0, 0, 2
comb, 2, 4 and 6 frames, ``capacity_comb_extra`` and 400 more  401, 401, 400 of 401     0, 0, 0     0, 0, 1
=============================================================  =======================  ==========  ==========

The columns count runs in which a burst got two records and runs in which a burst got none. The failing runs of the further seeds have two causes. In ``capacity_grid_extra_209`` and ``_375`` and ``capacity_comb_extra_382``, all with the starts over six frames, a carrier seen in nine frames, one short of C, is then hidden by a neighbour's preamble line two bins away and gets neither a record nor a drop. In ``capacity_grid_extra_172`` (four frames), ``_318`` and ``_395`` (six frames) a burst gets a second record from a new tone near its own after its entry has aged out, where the overlapping data spectra of several neighbours sum to more than the burst's own S, which the screen does not cover. In the run traced (172) the burst's context had ended early with a LOST record. Both are in the README's known issues.

``make model-lone-bursts`` runs one burst at a time through the whole model, at a random frequency within 13 kHz of the band centre, with random start, timing and phase and 256 payload symbols, in four segments of its own mode and rate. It covers every mode at both rates at Eb/N0 of 15 dB and 25 dB, 1,000 runs per case (``LONE_BURST_RUNS`` sets the number), and every burst must give exactly one detection and one record. Every run passes, and so do the 48,000 runs with ``LONE_BURST_RUNS=4000``.

``make model-busy-line`` runs a short burst A (16 data symbols, 12 dB) and a burst B on its upper or lower preamble line (within 0.2 bin of A's tone plus or minus Rs/2), with B starting from six frames before A's line to eight frames after its start in steps of two, at 0, 6 and 10 dB above A and 6 dB below, in every mode at both rates, 192 runs per case, and the second plan review's case (R11 in ``design_review.rst``) on 400 noise seeds. Each burst must give exactly one detection and one record, told by its frequency, with no other record, drop or busy context, except that B 6 dB below A may give none. The bursts lie in each other's band, so the records' status and payload are reported and not checked.

Bursts in adjacent bins
~~~~~~~~~~~~~~~~~~~~~~~

The outcomes that verification checks for two bursts one or two scanner bins apart are stated in ``interface.rst``. They follow from the peak tests and the merge radius (384, 1.5 bins):

- 300 Hz apart, adjacent bins cannot both be peaks (largest within one bin), so each frame gives at most one peak from the pair. The four-frame sum cancels the alternating beat, and the interpolated tones of these peaks fall within the merge radius of one entry, which takes them all. One burst is always lost.
- 600 Hz apart, the bin between the carriers holds the leakage of both and their beat, which is the same in every frame for an exact spacing. Bin-centred carriers of amplitudes A and B with phase difference D at every frame start give ``S[k+1] / S[k] = (A^2 + B^2 + 2 A B cos D) / (4 A^2)``, so the carrier A passes its shoulder test towards B only when ``64 A^2 > beta (A^2 + B^2 + 2 A B cos D)``. At equal amplitudes and the default beta this is ``cos D < -1/3``. The peaks then lie 512 apart and stay in two entries. Otherwise both carriers fail in most frames. Off the bin centres the range of D shrinks, and midway between bins each shoulder test sees the other carrier's two bins, so neither burst is found at any D.
- A spacing a little off 600 Hz makes D drift from frame to frame. A middle-bin peak can then create one entry that takes the peaks of both carriers, giving one detection for two bursts, or neither carrier reaches C.

Allocation
~~~~~~~~~~

The init token carries the context, the start sample, the coarse DDS word ``tone << 16`` and the per-burst settings: mode, rate and payload length of the segment, the segment index, ``UW``, ``PILOT``, ``SYNC_THR``, ``UW_LIMIT`` and the loop gains of the rate. The start sample is ``max(start estimate, 128 f - 7424, 0)`` for confirmation frame f, so the whole backlog is still in the ring with at least 512 samples to spare.

The invariant ``detections = records + drops + busy`` holds whenever no record is half sent. A context is released only by the record unit after the record's last word.

Scheduler and jobs
------------------

Each busy context has a read offset (14 bits) that counts its issued jobs. Job n of a context covers samples ``S0 + 64 n`` to ``S0 + 64 n + 63``. A context is eligible when it is busy, has no job in flight, is not finishing, and ``write count >= S0 + 64 (n + 1)``. Eligible contexts are served round-robin from the one after the last served. The init token of a context goes into the job stream before its first job, and every token passes the stages in order. At most one job per context is in flight.

A context is aborted when ``write count >= S0 + 64 n + 8192 - 64`` for its next job n, that is when its unread data would be overwritten within the next job's span. The abort token is issued once any token in flight for the context has retired, and it ends the burst with OVERRUN. The fetch also checks the ``lapped`` flag of every sample. A lapped sample voids the job: the stages drop all of its outputs and leave the context state as it was, and the burst ends with OVERRUN after the symbols of the previous job. Contexts that are finishing are not checked.

A context reaches the live edge when, after a job retires, fewer than 64 unread samples remain. The write count in the cycle the retire reaches the scheduler, minus the write count when the scheduler accepted the init token, is its catch-up figure, and its live bit is set. A burst that never reaches the live edge reports 0.

Scheduler state
~~~~~~~~~~~~~~~

The scheduler keeps these fields for each context:

==============  ========  ===============================================================
Field           Bits      Content
==============  ========  ===============================================================
start           22        low bits of S0
read offset     14        jobs issued since S0
catch-up        20        write count at the init, replaced by the catch-up figure at the live edge
flags           6         busy, in flight, job in flight, finishing, overrun, live
==============  ========  ===============================================================

The lag ``write count - S0`` is formed modulo 2^22. It is exact up to the abort point, because the init token's start is at most 2^21 samples behind the write count and the read position stays below 2^20. Once the abort point is passed, the overrun flag holds the abort request, so later wrapping of the lag is harmless. A job token's start sample lies less than the abort lag behind the write count at the grant. Its low 22 bits are the kept start plus the read position, and its high bits are those of the write count at the grant, less one where the low bits wrapped. Both high parts are registered at the grant, so the wrap only selects between them. An abort token carries a start of zero, because no stage reads it.

The catch-up figure is below 2^20 samples. At the live edge fewer than 64 samples lie beyond the read position, which is at most ``64 (2^14 - 1)`` because the read offset does not wrap (frame sync ends every burst long before), and the write count at the init is at least S0. The field therefore holds the figure exactly, and no saturation is needed. It reads as zero while the live bit is clear.

The 32 lag compares are registered. For each context the scheduler keeps the result for the write count of the last edge and for one sample more, and picks one by whether the count has moved since. Eligibility and the abort point are therefore exact to the cycle, given at most one sample per cycle and a running scheduler clock while any context is busy. A grant is held for one cycle in an issue stage, where the start sample is formed, before it reaches the output register, so a job or abort token leaves one cycle later than its grant. Init tokens go straight to the output register and wait while a grant is staged. The added cycle is one in about 690 per job and leaves the cycle budget unchanged.

A context with a job or an abort due is granted before every other context has been granted once, that is within 31 grants to other contexts, and within 32 cycles when the front takes a token every cycle and no init token waits.

Unit interfaces
---------------

The units talk over these channels. Valid/ready channels follow the AXI4-Stream rules. Pulses are one cycle long and are never held off.

=============================  ==========================  ==================  ===========================================
From, to                       Content                     Type                Protocol
=============================  ==========================  ==================  ===========================================
ring to all                    write count, frame tick     64 bits, pulse      every cycle
scanner, ring                  frame sample reads          ``ring_req_t``      valid/ready, in-order responses
front, ring                    job sample reads            ``ring_req_t``      valid/ready, in-order responses
scanner, allocator             peaks and frame markers     ``peak_t``          valid/ready
registers to scanner, alloc.   settings at the frame tick  structs             level, latched at the tick
allocator, scheduler           init tokens                 ``token_t``         valid/ready
scheduler, front               init, job, abort tokens     ``token_t``         valid/ready
front, back                    tokens and decimated data   ``front_beat_t``    valid/ready
back, front                    DDS correction              ``freq_update_t``   pulse
back, frame sync               tokens, symbols, job ends   ``back_beat_t``     valid/ready
frame sync, back               UW lock of a context        context             pulse
frame sync, scheduler          token retired, finishing    context             pulses
frame sync, record unit        soft values                 ``rec_write_t``     pulse
frame sync, record unit        init of a context           context             pulse
frame sync, record unit        finish with header fields   ``header_t``        valid/ready
scheduler, record unit         catch-up per context        32 x 20 bits        level
record unit, allocator, sched  release                     context             pulse
units, idle control            activity, valids, pulses    bits                level
idle control, pipeline units   gated clock                 1 bit               clock
units, registers               counter and irq events      bits                pulses
=============================  ==========================  ==================  ===========================================

Every beat from the front and from the back carries its job's token and names its context in ``tok.ctx``. Frame sync retires a context's token no later than it passes that context's finish to the record unit. For every finish it sends, OVERRUN included, frame sync sends a finishing pulse to the scheduler in the cycle of the retire that ends the burst. A finishing pulse after that retire would leave the context eligible in between, and a loaded context would get one more job, which could still be in flight when the record unit releases the context. A context is therefore never released with a token in flight (``release_none_in_flight_a`` in ``cbd_top``). The front fetches a job's 64 samples into a job buffer before it mixes any of them, so it knows whether the job is void when it passes the job token on. A void job's token carries ``void_job`` and no data beats. Every token (init, job, abort) is retired by frame sync once it has been handled, and the scheduler keeps at most one token per context in flight, including init and abort tokens.

Front
-----

The front state of a context is the DDS phase (32 bits, zero at the init token), the DDS word and the last 28 mixed samples of the decimator (zero at the init token).

For each input sample x in order, with ``p = phase[31:22]``, ``C = cosq(p)``, ``S = sinq(p)``:

.. code-block:: text

   yi = rnd(xi * C + xq * S, 13)        15 bits
   yq = rnd(xq * C - xi * S, 13)
   phase = phase + word

``sinq(p)`` for the quadrant ``p[9:8]`` and index ``i = p[7:0]`` is ``SINE_QUARTER[i]``, ``SINE_QUARTER[255 - i]``, ``-SINE_QUARTER[i]`` and ``-SINE_QUARTER[255 - i]``. ``cosq(p) = sinq(p + 256)``.

After every fourth mixed sample (relative index 4 m + 3 from S0) the decimator gives ``z[m] = sat(rnd(sum over i of DECIM[i] * y[4 m + 3 - i], 15), 16)`` for i = 0 to 31, with y before S0 taken as zero. A job gives 16 decimated samples.

The DDS word starts as the coarse word of the init token. The back stage's data-aided correction, found during job k, is added to it from the first sample of job k + 1.

Back
----

Matched filter
~~~~~~~~~~~~~~

At 4,800 baud ``w[j] = sat(rnd(sum over i of RRC4[i] * z[j - i], 15), 16)`` for i = 0 to 32. At 2,400 baud only every second output is formed, ``w[j] = sat(rnd(sum over i of RRC8[i] * z[2 j + 1 - i], 15), 16)`` for i = 0 to 64. Either way there are 4 MF samples per symbol and j counts them from the start sample. A job gives 16 MF samples at 4,800 baud and 8 at 2,400. The centre of ``w[j]`` passed the input at sample ``S0 + 4 j - 76.5`` (4,800) or ``S0 + 8 j - 136.5`` (2,400).

Context windows
~~~~~~~~~~~~~~~

The windows are fixed in symbols from the start sample (symbol k is MF sample 4 k). They lie inside the carrier of every burst that is first seen within its first 64 carrier symbols with the default guard of 256 samples.

=====================================  ===============  ===============
Phase                                  4,800 baud       2,400 baud
=====================================  ===============  ===============
carrier surely present                 56 to 119        28 to 91
frequency estimate                     66 to 97         38 to 69
correction applied from MF sample      400              280
phase and amplitude estimate           111 to 118       80 to 87
loops start, symbol L0                 120              90
UW search limit (default)              288              288
=====================================  ===============  ===============

Symbol numbers here count MF samples, so they lag the input by the filter delay of 76.5 or 136.5 samples. The window bounds already take that delay and the filters' spans into account.

Frequency estimate
~~~~~~~~~~~~~~~~~~

With ``v[k] = w[4 (j + k)]`` for the 32 symbols of the window, where j is the first symbol of the window, we form ``R = sum over m = 1..16 of sum over k = 16..31 of v[k] * conj(v[k - m])``, with 64-bit accumulators for the real and imaginary parts. Every lag has 16 terms, so the mean lag is 8.5 and the angle of R grows linearly with the offset. This is the estimator of Luise and Reggiannini with M = 16, which stays within a factor of 2 of the Cramér-Rao bound at the SNRs of interest, where a one-lag estimator is 3 to 5 times worse.

R is shifted right by the smallest s that brings both parts into the range of 23-bit signed numbers, and the CORDIC gives its angle a (20 bits, turns). The DDS correction is ``rnd(a * K, 8)`` with K = 7710 at 4,800 baud and 3855 at 2,400, where a is taken as a signed 20-bit number. The range is +-282 Hz at 4,800 baud and +-141 Hz at 2,400.

CORDIC
~~~~~~

The vectoring CORDIC takes (x, y) as 24-bit signed values. If x is negative it negates both and starts the angle at 2^19, else at 0. Then for i = 0 to 15: if y >= 0, ``(x, y) = (x + (y >>> i), y - (x >>> i))`` and the angle grows by ``CORDIC_ATAN[i]``, else ``(x, y) = (x - (y >>> i), y + (x >>> i))`` and it shrinks by ``CORDIC_ATAN[i]``. Internal values are 27 bits. The angle wraps in 20 bits, and x is the magnitude times 1.6468.

Phase and amplitude estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``P = sum of v[k]`` over the 8 symbols of the phase window (19 bits). The CORDIC gives its angle b and magnitude ``A`` (the final x). The carrier loop starts with ``theta = b << 12``, minus 2^29 for QPSK and OQPSK so that s0 lands on the diagonal. The sequential divider gives the gain ``G = min(floor(3536390726 / max(A, 1)), 2^24 - 1)``, which scales the carrier amplitude to 4096. G is the soft-value gain of the burst and is set once.

Interpolation and normalization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The timing state tau is an unsigned Q16.16 count of MF samples. At the loop start tau = 4 L0, the timing integrator iota is 0, the carrier frequency nu is 0, the step count k is 0, and the timing is not set (see Timing acquisition).

The cubic Farrow interpolator at base n and fraction mu (16 bits) uses ``x[n-1]`` to ``x[n+2]``:

.. code-block:: text

   c3 = -x[n-1] + 3 x[n] - 3 x[n+1] + x[n+2]
   c2 = 3 x[n-1] - 6 x[n] + 3 x[n+1]
   c1 = -2 x[n-1] - 3 x[n] + 6 x[n+1] - x[n+2]
   t  = (c3 * mu) >>> 16
   t  = ((t + c2) * mu) >>> 16
   t  = ((t + c1) * mu) >>> 16
   y  = sat(rnd((t + 6 x[n]) * 10923, 16), 16)

Step k runs once ``w[n+2]`` exists, with ``n = tau[31:16]`` and ``mu = tau[15:0]``. The back keeps the 8 newest MF samples of a context between jobs. A read outside those and the job's own samples gives zero, and a job runs at most 8 loop steps. This only matters if tau stalls or runs backwards. It forms the on-time value at tau from ``w[n-1..n+2]`` and the midpoint value at tau - 2 from ``w[n-3..n]``, on I and Q alike. Each is normalized with ``a = sat(rnd(y * G, 16), 16)`` (Q12, carrier amplitude 4096).

Derotation and decisions
~~~~~~~~~~~~~~~~~~~~~~~~

Both values are derotated before the decisions, the TED and the OQPSK Q pick. The on-time value uses theta and the midpoint uses ``theta - (nu >>> 1)``, the carrier phase half a symbol earlier. Without that the TED gain would go as the cosine of the burst's random phase. With ``p`` the top 10 bits of the phase:

.. code-block:: text

   di = sat(rnd(ai * cosq(p) + aq * sinq(p), 15), 16)
   dq = sat(rnd(aq * cosq(p) - ai * sinq(p), 15), 16)

d is the derotated on-time value and md the derotated midpoint. A hard decision is +1 for a value of 0 or more and -1 otherwise.

- BPSK: uI(k) from di.
- QPSK: uI(k) from di and uQ(k) from dq.
- OQPSK: uI(k) from di, and uQ(k - 1) from the Q of md, because Q is offset by half a symbol.

Timing error detector
~~~~~~~~~~~~~~~~~~~~~

The zero-crossing detector uses ``t(a, b) = (a - b) / 2``, which is -1, 0 or +1:

- BPSK: ``et = mdi * t(uI(k-1), uI(k))``.
- QPSK: ``et = mdi * t(uI(k-1), uI(k)) + mdq * t(uQ(k-1), uQ(k))``.
- OQPSK: ``et = mdi * t(uI(k-1), uI(k)) + dq(k-1) * t(uQ(k-2), uQ(k-1))``, where dq(k-1) is the Q of the previous step's derotated on-time value.

et is saturated to 16 bits. It is 0 in step 0, and for OQPSK also in step 1.

Carrier phase detector
~~~~~~~~~~~~~~~~~~~~~~

- BPSK: ``ec = dq * uI(k)``.
- QPSK: ``ec = (dq * uI(k) - di * uQ(k)) * 181 >>> 8``.
- OQPSK: ``ec = ((dq(k-1) - c_trans * (uQ(k-2) + uQ(k-1))) * uI(k-1) - (mdi - c_trans * (uI(k-1) + uI(k))) * uQ(k-1)) * 181 >>> 8`` with c_trans = 1830, and ``ec = 0`` in step 0.

ec is saturated to 16 bits. The factor 181/256 gives all three modes a detector gain of 4096 per radian.

In OQPSK each product takes the quadrature of one rail at the strobe of the other rail, where that other rail is in transition. dq(k-1) is the Q rail at the I strobe of symbol k - 1, between uQ(k-2) and uQ(k-1), and mdi is the I rail at the Q strobe of symbol k - 1, between uI(k-1) and uI(k). A rail in transition carries no phase, but its value is as large as the phase term and made the detector self-noise limited (1.53 times the linear-loop figure at 2,400 baud in ``curves``). We therefore take off its expected value from the two decisions around it before the product. c_trans is the mean of a rail half a symbol from its own strobe, taken with the sign of the symbol before it, at the nominal rail amplitude 2896 (0.632 of it for the transmit filter, decimator and matched filter, measured on the model). What is left comes from the symbols 1.5 symbols away and is small. On the carrier and the alternating preamble the two terms leave the same offset, which cancels or alternates from step to step, so the gain there is 4096 per radian as well. dq(k-1) and uQ(k-2) are kept from the step before, as for the timing detector. ``c_trans * (u + u')`` is 0 or +-3660, so no multiplier is needed for it, and the products with a decision are sign changes.

We kept the detector on the strobe of the other rail. Taking each rail only at its own strobe (``mdq(k) * uI(k-1) - di(k-1) * uQ(k-1)``) removes the self-noise too, but its phase gain comes only from the rail in transition, 0.632 of the full gain. Scaled back to 4096 per radian, it doubled the phase variance (3.07 times the linear-loop figure at 2,400 baud, measured on a trial model with the phase-variance run of ``curves``).

Loop update
~~~~~~~~~~~

With the carrier gains (Kp, Ki) of the acquisition set before UW lock and of the tracking set after, and the timing gains (Kpt, Kit):

.. code-block:: text

   nu    = sat(nu + ec * Ki, 32)
   theta = theta + nu + ((ec * Kp) << 4)                   mod 2^32
   iota  = sat(iota + rnd(et * Kit, 16), 24)                          tracking only
   tau   = tau + 4 * 2^16 + ((et * Kpt) >>> (8 + 2 s)) + iota      mod 2^32    timing set
   tau   = tau + 4 * 2^16                                           mod 2^32    timing not set

The lines apply in order, so theta takes the new nu and tau the new iota. s is 0 in acquisition and 1 in tracking. The switch to the tracking gains applies from the first step of the job after the one in which frame sync found the UW, the same job-boundary rule as the frequency correction. iota is not updated in acquisition, so it is 0 at the switch and the timing loop acquires as a first-order loop.

The integrator step is rounded. With a plain shift the step is half a unit low on average and its dead band lies on one side of zero, so the integrator settles only where the detector output averages about +33. The mean timing error of the two clock-offset bursts of ``model-decode`` moved by 0.012 MF samples with the rounding.

Before the timing acquisition below, the timing loop met the alternating preamble with the timing error of the start sample, up to half a symbol. With the integrator running in acquisition, that pull-in charged it to up to 3% of a symbol per step (8,000 in iota), which had not decayed by the end of the UW. The timing then slid a whole symbol within the UW, and the burst ended as LOST at the first pilot block with half of its bits wrong, or slid after lock and ended as LOST at a later pilot block. The old rule, iota held to 9 bits in tracking, only cut the charge back to +-970 ppm at lock, and the wide loop then kept iota at that limit for much of a burst.

The loops are worked to a symbol clock offset of up to +-100 ppm, which moves the timing by 26 units of tau per step. At the BPSK data gain the first-order loop of the acquisition follows it with a lag of at most 0.0067 MF samples, and the tracking loop with at most 0.027 until iota has taken the drift up. ``model-decode`` runs a BPSK burst of 2,048 data symbols at +100 ppm and one at -100 ppm, and requires the mean timing error of their data symbols from 300 on to differ by less than 0.01 MF samples.

Timing acquisition
~~~~~~~~~~~~~~~~~~

The loops start on carrier symbols, which carry no timing information, so the preamble arrives with the timing error of the start sample, anywhere within half a symbol. The zero-crossing detector has no restoring force half a symbol off, and a loop that pulls in from there can hang near that point for most of the preamble. The timing is therefore set once from a data-aided estimate over the alternating preamble, and the loop only tracks from the small error left after it. The same sums give the phase of the alternating component, so the carrier phase is set again at that moment.

On the alternating preamble the MF output is a sine wave at Rs/2 along one direction u of the complex plane, whose peaks are the symbol instants. With a timing error of e MF samples (on-time value late for e > 0), the derotated on-time value of step k is ``(-1)^k A cos(pi e / 4) u`` and the derotated midpoint value, two MF samples earlier, ``(-1)^k A sin(pi e / 4) u``, up to one sign common to all steps. u is the I axis for BPSK and OQPSK (where only the I rail alternates) and the diagonal for QPSK, turned by whatever phase error the carrier loop has at the time. A constant, such as the carrier segment or the OQPSK Q rail, adds nothing to sums taken with the alternating sign over an even number of steps, so a window may start in the carrier.

Until the timing is set:

- the timing detector is not applied, so tau grows by exactly ``4 * 2^16`` per step and iota stays 0;
- step k adds ``(-1)^k`` times di, dq, mdi and mdq to the sums CI, CQ, SI and SQ (the derotated on-time and midpoint values of the step, in every mode);
- a window closes at the end of every job in which a step with ``k mod 16 = 15`` ran, and every step of that job counts to it;
- at every close, nu as it stands before the set test is saved as nu0.

The four sums are 24-bit signed and are 0 at the loop start, and nu0 is 0 at the loop start. With tau growing by exactly one symbol per step, a job has 4 steps at 4,800 baud and 2 at 2,400 before the set, so a window holds exactly the steps 16 m to 16 m + 15.

With ``C = CI + j CQ`` and ``S = SI + j SQ`` we have ``C = c u`` and ``S = s u`` with real c and s, so ``C + j S = (c + j s) u`` and ``C - j S = (c - j s) u``. The sum and difference of their angles give the timing phase and the direction of u, each modulo half a turn, without a multiplier. When a window closes, the CORDIC gives the angle and magnitude of two vectors, one after the other. A window of 16 steps keeps every sum within 2^19 in magnitude, so their sums and differences fit the CORDIC's 24-bit inputs:

.. code-block:: text

   (alpha, m1) = CORDIC(CI - SQ, CQ + SI)
   (beta, m2)  = CORDIC(CI + SQ, CQ - SI)

If ``m1 + m2 >= Tt`` the timing is set:

.. code-block:: text

   da    = (alpha - beta) mod 2^20, as a 20-bit signed number
   sa    = (alpha + beta) mod 2^20, as a 20-bit signed number
   phi   = ((sa >>> 1) - u0) mod 2^19, as a 19-bit signed number
   tau   = tau - (da >>> 2)                                         mod 2^32
   theta = theta + (phi << 12)                                      mod 2^32
   nu    = nu0

u0 is 0 for BPSK and OQPSK and 2^17 (an eighth of a turn) for QPSK. The three corrections apply to the state that the next job starts from, and nu0 is the value saved at the previous close, before the window that sets the timing. The sums are cleared at every close, whether or not the timing was set, and are not used after the set.

``alpha - beta`` is twice the angle of ``c + j s``, which is ``pi e / 4``, so ``da >>> 2`` in units of 2^-16 MF sample is e. A shift of tau by a whole symbol (4 MF samples) only changes which symbol a step takes, and the UW search finds it, so the correction is taken modulo a symbol and stays within +-2 MF samples. Half a symbol off gives c near 0 and s at full size, and both corrections of +-2 are right. ``(alpha + beta) / 2`` is the angle of u modulo half a turn, and phi is its distance from where u belongs, within a quarter turn. A half-turn error of the carrier is left to the four rotations of the UW search, as before.

The carrier correction and nu0 are there for OQPSK. While the timing is half a symbol off, the OQPSK carrier detector sees the I rail at its zero crossings, its restoring force vanishes at zero phase error, and noise drives the carrier toward a quarter turn during the preamble steps before the set (T1 in the review). The phase of u undoes the turn, and nu0 undoes the charge that the integrator took in the window that sets the timing. For BPSK and QPSK phi is small and the correction only removes the phase error of the moment. The sums are complex so that a carrier phase error of any size before the set, a quarter turn included, leaves the magnitude and the timing estimate unchanged (T2).

Tt is the sum of the two magnitudes for a window that is all preamble, halved, at the nominal amplitude and in the CORDIC's scale (``2 * 16 * amplitude * 1.6468 / 2``):

==============  ============================  ==========
Mode            Amplitude of u                Tt
==============  ============================  ==========
BPSK, QPSK      4096                          107,921
OQPSK           2896.3 (I rail only)          76,314
==============  ============================  ==========

The preamble starts between steps 0 and 64 at 4,800 baud and between steps 2 and 66 at 2,400, for every burst first seen within its first 64 carrier symbols. It is 32 symbols long, so it always holds one window of 16 preamble steps, and a window with about 8 preamble steps or more reaches Tt. The set therefore comes within the preamble, at most 24 steps after its start. The step that spans the end of the carrier sees the transition, which biases a window that is only partly preamble by about one step's amplitude, up to about 0.3 MF samples with 8 preamble steps. The first-order loop of the acquisition pulls that in during the rest of the preamble and the UW. The estimate error of a full window at Eb/N0 of 6 dB is about 0.1 MF samples rms.

A window of carrier or noise only reaches Tt only when the noise sum is half the size of a full preamble window, about ``exp(-4 Es/N0)`` per window. The timing is then set from noise, and the loop starts from a random error as it did before the set existed.

Each symbol beat carries the flag ``timed``, which is 1 when the timing was set before the step that gave the beat. Frame sync searches the UW only on symbol beats with ``timed`` set (see UW search). A burst whose timing is never set is not locked and ends as NO_UW at the search limit.

Per context the back keeps CI, CQ, SI, SQ, nu0 and the set flag until the set. The timing estimate runs at the end of the job, after its last step and before its job-end beat, like the frequency and phase estimates.

With the start timing swept over a whole symbol in sixteenths at 6 dB, 1,600 bursts per mode and rate, 99.88% to 100% of the bursts lock at the right position, rotation and pairing, with a timing error at lock of 0.13 to 0.17 MF samples rms (``model-timing-sweep``). The OQPSK BER loss at 1e-3 went from above 1e-3 up to 9.5 dB to 0.39 dB and 0.55 dB at 4,800 and 2,400 baud (``curves``). The first text, with one real projection per mode and no carrier correction, left OQPSK at 1.93 dB in ``curves-quick`` on a trial model.

Symbols out
~~~~~~~~~~~

Step k gives symbol L0 + k as ``(di, dq)`` for BPSK and QPSK. For BPSK frame sync uses only di for the soft values, the UW and the pilots, and dq enters only the Es/N0 estimate. For OQPSK step k (from 1 on) gives symbol L0 + k - 1 as ``(di(k-1), mdq(k))``. Symbols go to frame sync with their index, the tau the step started from and the ``timed`` flag. Each job ends with a job-end beat that carries the DDS word in use, including a correction found in that same job. The frequency update to the front is sent in the estimate job, before its job-end beat.

Loop gains
~~~~~~~~~~

The carrier loop is a second-order PI loop, and so is the timing loop in tracking. We size them with the loop-design equations of "New Architecture of π/3-BPSK Demodulator for Transionospheric Links" (IRJET vol. 10 no. 12, 2023), section 2.2. With damping zeta = 0.707 and the design parameter ``theta_d = Bn T / (zeta + 1 / (4 zeta))``, the loop constants are ``Kp K = 4 zeta theta_d / (1 + 2 zeta theta_d + theta_d^2)`` and ``Ki K = 4 theta_d^2 / (1 + 2 zeta theta_d + theta_d^2)``, where K is the detector gain and Bn the one-sided noise bandwidth. The natural frequency is ``omega_n T = 2 theta_d``. For given register values the equations are inverted with ``D = 1 / (1 - Kp K / 2 - Ki K / 4)``, ``theta_d = sqrt(Ki K D / 4)`` and ``zeta = Kp K D / (4 theta_d)``. The steady-state phase error variance of the linear loop is ``Bn T / (Es/N0)``, the figure the phase-variance run compares against.

- The carrier detector gain is 4096 per radian and one phase unit is 2^-32 turn, so the register values are ``Kp_reg = Kp * 2^32 / (2 pi 4096 16)`` and ``Ki_reg = Ki * 2^32 / (2 pi 4096)``.
- Acquisition uses ``Bn T = 0.03`` at both rates. The frequency error left by the data-aided estimate is about 7 Hz rms at 4,800 baud and Eb/N0 of 6 dB (within 2 times of the bound), and the loop pulls in 3 standard deviations, ``2 pi 22 Hz T = 0.029`` rad per symbol, below ``2 zeta omega_n T = 0.080``.
- Tracking uses ``Bn T = 0.01`` at 4,800 baud and 0.02 at 2,400, so omega_n is 90.5 rad/s at both rates and a 100 Hz/s ramp leaves a steady phase error of ``2 pi 100 / omega_n^2 = 0.077`` rad (4.4 degrees).
- The timing registers are sized for ``Bn T = 0.06`` with the detector gain of the BPSK alternating preamble, 3217 per MF sample of timing error, so ``Kpt = Kp * 2^24 / 3217`` and ``Kit = Ki * 2^28 / 3217``. Before the timing acquisition, a narrower loop (0.02) stayed too long near the detector's unstable point half a symbol off and ended OQPSK bursts and some BPSK bursts as LOST (``curves-quick``). The loop now starts within about 0.1 MF samples of the symbol instants, and a trial model with half the acquisition bandwidth (the shift 9 in place of 8) gave the same BER losses and UW lock in ``curves-quick`` and no fewer records with status OK and a wrong payload in ``curves-short``, so the register values stay.
- In acquisition only Kpt acts, a first-order loop with ``Bn T = Kp K / (2 (2 - Kp K))``. In tracking the shifts of the loop update take Kpt / 4 and Kit / 16. The acquisition bandwidth kept after lock let the timing jitter and its integrator wander by up to 0.5% of a symbol per step, and with the integrator unclamped it slipped whole symbols at Eb/N0 of 5 to 6 dB (BER runs of ``curves`` on a trial model).

The zero-crossing detector has a gain of ``pi A / 4`` per MF sample on the alternating preamble for each rail that alternates, where A is the rail amplitude (4096 for BPSK, 2896 for QPSK and OQPSK). On random data a transition gives ``0.654 A``, the slope of the raised-cosine pulse pair at the midpoint between two symbols of opposite sign, and the rail changes sign on half of the symbols. The preamble alternates on every rail except the Q rail of OQPSK. The gain, and with it the loop, therefore differs by mode and segment. Tracking starts after the UW, so it runs only at the data gain.

=====================  ======  ===========  ================  ===========  =================
Mode and segment       K       Acq. Kp K    Acq. Bn T         Trk. zeta    Trk. Bn T
=====================  ======  ===========  ================  ===========  =================
BPSK preamble          3217    0.148        0.040             0.686        0.0144
QPSK preamble          4550    0.209        0.058             0.82         0.018
OQPSK preamble         2275    0.104        0.028             0.57         0.0116
BPSK data              1340    0.062        0.016             0.44         0.0089
QPSK and OQPSK data    1895    0.087        0.023             0.52         0.0105
=====================  ======  ===========  ================  ===========  =================

The first-order acquisition has no damping figure. The tracking loop is second order on the data, with zeta 0.44 for BPSK and 0.52 for QPSK and OQPSK, below the 0.707 of the carrier loop. At the BPSK preamble gain the tracking constants are ``Kp K = 0.0369`` and ``Ki K = 0.00074``, which give theta_d 0.0137.

We kept Kit / 16 in tracking. A trial model with Kit / 32 (zeta 0.68 for BPSK and 0.81 for QPSK and OQPSK on data, Bn T 0.0072 and 0.0091) moved the BER loss at 1e-3 by at most 0.02 dB in any mode and lost the same bursts in ``curves``.

=================  ========  ========  =================
Loop               Bn T      Kp reg    Ki reg
=================  ========  ========  =================
carrier acq.       0.03      802       513
carrier trk. 4800  0.01      274       59
carrier trk. 2400  0.02      542       231
timing             0.06      770       986
=================  ========  ========  =================

The timing loop uses the one register pair in both phases, with the shifts of the loop update. The Bn T of 0.06 in the table is that of the register values at the BPSK preamble gain, and the loop runs at the figures of the mode table above.

Frame sync
----------

Soft values
~~~~~~~~~~~

Each component becomes ``s = min(max(d >>> 10, -8), 7)``. The quantizer has no zero level, so s stands for s + 1/2. The nominal amplitude 4096 gives 4 (or -4) and a QPSK component gives 2 (or -3). The rotation ``rot(r)`` of a pair (I, Q) is (I, Q), (Q, -I), (-I, -Q) and (-Q, I) for r = 0 to 3. ``proj`` is I for BPSK and I + Q for QPSK and OQPSK. For BPSK the Q soft value is zero, so c(1) and c(3) are zero. The correlations rotate with a plain -s. Soft values written to the record are rotated with -s taken as -1 - s, which keeps the mid-rise meaning and the 4-bit range. Pattern bit b maps to ``u = 1 - 2 b``, with the first symbol sent being bit 31 of ``UW`` and bit 15 of ``PILOT``.

UW search
~~~~~~~~~

For every symbol beat with ``timed`` set and of index below the search limit, once the context has given 32 symbol beats, timed or not, ``c(r) = sum over i of u(i) * proj(rot(r, s(i)))`` over the last 32 soft pairs, i = 0 being the oldest. The best r is the lowest r with the largest c. The window magnitude is ``M = sum of m(a(n)) + m(b(n))`` over the 32 beats (a(n), b(n)) of the window, with (a(n), b(n)) the soft pair of symbol beat n as it arrives, before any rotation or alignment, and ``m(s)`` is s for s of 0 or more and ``-1 - s`` otherwise (0 to 7, the same for s and ``-1 - s``). A beat gives a candidate when these tests hold:

- ``c(best) >= T``, where T is the UW threshold for BPSK and ``thr + (thr >> 1)`` for QPSK and OQPSK;
- ``16 * c(best) >= 10 * M``.

A candidate is held until the next symbol beat of the same context. Job-end beats, tokens and the beats of other contexts neither take nor replace it. If that symbol beat gives a candidate with a larger c, that one is held instead. Otherwise the held candidate is taken as the UW on that beat, which then counts as the first data symbol. The UW is therefore found one symbol beat after the beat that completed it, and this can be in the next job of the context. Its rotation R and alignment are fixed, and the timestamp and the Es/N0 estimate are taken from the held beat and its window. Frame sync sends the lock pulse to the back before it retires the job in which the UW is taken.

A held candidate is taken only on a symbol beat. If the next job of the context is void, or an abort comes first, the burst ends as OVERRUN without UW lock, with no symbols, a zero timestamp and a zero Es/N0 field.

The widths are fixed by the ranges. c is 11 bits signed. A held c has passed ``c >= T`` with T never negative, so it is kept as 10 bits unsigned (at most 512). ``16 c`` reaches at most 8,192 and ``10 M`` at most 4,480 (M at most 448), both within 15 bits signed.

The first test alone scales with the gain G, which comes from only 8 symbols. When G came out high, a sidelobe of the UW against the alternating preamble or the carrier reached T one or more symbols before the UW did, and the burst ended as LOST at its first pilot block (7 of 2,000 BPSK bursts at 4,800 baud in ``curves``). The second test compares c with the magnitude of the same 32 values, so it does not depend on G. A clean UW gives ``16 c / M`` of about 18 for BPSK and 20 for QPSK, and the sidelobe next to it about 6. The factor 16 / 10 is fixed and needs no register, and the products are shifts and adds.

An earlier design had a third test for BPSK and QPSK, a correlation of the 16 beats before the window with the alternating preamble, against a lock one symbol off, on a sidelobe inside the carrier, or with the timing half a symbol off. The timing acquisition removed the cases it was there for. The timing is set within the preamble and the windows of beats before the set are not searched, so no candidate can end inside the carrier, and the timing is no longer half a symbol off at the UW. A lock one symbol off meets a sidelobe of the UW, which fails the first two tests. With the new acquisition a trial model without the tail test gave the same records with status OK and a wrong payload in ``curves-short`` (none in BPSK, 13 in QPSK, all at 4 dB) and two fewer BPSK bursts ending as NO_UW, so the test and the 16 beats that it read are gone. Frame sync keeps the 32 beats of the window per context.

The one-beat hold is for OQPSK with the loops settled half a symbol off. Alignment 0 then pairs the I of a symbol with the Q of the one before. The UW sends the same bit on both rails, so that pairing passes both tests one beat before alignment 1 reaches the full UW, and its data have about a quarter of their bits wrong. With the hold the full correlation of the next beat wins. This also holds across a job boundary, for example with the partial alignment-0 candidate on the last symbol of one job and the full UW in alignment 1 on the first symbol of the next.

OQPSK has one more ambiguity. The timing and carrier loops can settle half a symbol late or early with the phase turned by 90 degrees. The timing acquisition sets both from the preamble, so this is rare, but at 4 dB and 5 dB the loops still reach that state during the UW now and then. A trial model that searched alignment 0 only gave 15 records with status OK and a wrong payload in the OQPSK runs of ``curves-short`` (one at 5 dB) against 8 with both alignments (all at 4 dB), so both alignments stay, and with them the hold. The decisions are then paired across symbols, and a half-symbol shift of OQPSK reflects the constellation, which no rotation undoes. For OQPSK, with symbol beat n carrying the soft pair (a(n), b(n)), the search therefore runs over two alignments: alignment 0 pairs (a(n), b(n)) and alignment 1 pairs (b(n-1), -a(n)), with -a taken as ``-1 - a`` on soft values so that it stays within -8 to 7 and keeps the mid-rise meaning. c is taken for both alignments and all four rotations. The best is the largest c, and on a tie the lower alignment and then the lower r. The alignment found at lock is used for every later pair (data and pilots) and for the Es/N0 values, which are paired the same way from the derotated values with a plain negation. In alignment 1 the oldest pair of the window needs the b of the beat before the window, so frame sync keeps the soft Q of the beat that last left the window with the window. The first beat of a context has no b(n-1), which is taken as zero. M is the same for both alignments. A symbol with index at or above the limit, before lock and with no candidate held, ends the burst as NO_UW with no symbols, whether or not its ``timed`` flag is set. A beat without ``timed`` is neither searched nor compared, and it cannot take a candidate, because no candidate is held before the first beat with ``timed`` set. A symbol at or above the limit that follows a held candidate is still searched. It can replace a candidate that was held below the limit, but a candidate held at or above the limit is taken on the next symbol beat whatever that beat gives. A burst is therefore locked by symbol limit + 1 at the latest.

At lock the timestamp is formed from ``tau_uw = tau(k) - 124 * 2^16``, where tau(k) is the tau carried by the symbol beat that completed the UW (the held beat). For OQPSK the offset is 128 * 2^16 in alignment 0 and 130 * 2^16 in alignment 1. Then: ``ts = 256 S0 + (tau_uw >> 6) - 19584`` at 4,800 baud and ``256 S0 + (tau_uw >> 5) - 34944`` at 2,400, in 1/256 sample. The record holds ``ts >> 8`` and ``ts[7:0]``.

Es/N0
~~~~~

With the derotated values d of the 32 UW symbols rotated by R, ``p(i) = u(i) * di`` for BPSK and ``(u(i) * (di + dq) * 181) >>> 8`` otherwise, ``Sa = sum p(i)`` and ``E = sum (di^2 + dq^2)``. With ``Num = Sa^2`` and ``Den = 32 E - Sa^2`` (1 if not positive), ``L(x) = 256 e + LOG2_FRAC[m]``, where e is the position of the leading one of x and m the 8 bits below it (zero-filled), and ``L(0) = 0``. The field is ``sat(rnd((L(Num) - L(Den)) * 771, 12), 16)`` in 1/16 dB. It is zero when ``enable_esn0`` is off.

The d values of the held window are used, not those of the last 32 beats. The estimator keeps 32 d pairs per context in a ring, and frame sync writes a beat to it once the beat's search has decided, except for the beat that takes the UW. The ring then still holds the held window when the estimator reads it. Alignment 1 also needs the Q of the beat before the window, which the held beat's write replaced in the ring. Frame sync keeps that value with the held candidate (16 bits per context). A ring two beats deeper (34 beats, 2,048 more bits in all) would no longer fit a 1024-deep macro, and forming Sa and E at every candidate would keep 59 bits per context but run a whole estimate of about 76 cycles on every candidate beat, which the cycle budget does not allow.

The finish waits for the estimate. With a payload of 1 the beat that takes the UW is also the last data symbol, and the record is queued only after the Es/N0 field has been written into the context state.

Payload and pilots
~~~~~~~~~~~~~~~~~~

After the UW every symbol is a data symbol, except that after every 256 data symbols (when more are due) the next 16 are a pilot block. Data symbols are written to the record rotated by R, one soft value for BPSK and two for QPSK and OQPSK. The burst ends as OK when the payload length is reached.

Pilot block b (b from 1) follows data symbol 256b - 1. It is checked on the next symbol beat of the context after its last pilot symbol, which is always data symbol 256b. A job-end beat or a token in between does not trigger the check, because the window at offset +1 below needs that symbol. With p the first beat of the block and ``pair(a, n)`` the soft pair of beat n in alignment a, ``c(a, o, r) = sum over i = 0..15 of u(i) * proj(rot(R + r, pair(a, p + o + i)))`` with the pilot pattern. Both pilot thresholds are scaled for QPSK and OQPSK as T is (``thr + (thr >> 1)``).

- The on-grid correlation c0 is ``c(A, 0, r)`` for the alignment A in use, with r the lowest rotation that gives the largest value.
- The off-grid correlation c1 is the largest ``c(A, o, r)`` for o of -1 and +1 and every r. For OQPSK it also covers ``c(1 - A, o, r)`` for o of -1, 0 and +1.

The block fails when one of these rules applies, tested in this order:

1. ``c1 > c0`` and c1 reaches the pilot threshold. The block is off grid.
2. c0 is below the loss threshold.
3. The best r is not 0. The block was found at another rotation, which sets the slip field of the header.

The pilot threshold enters rule 1 only. On the trigger beat the check follows the slip watch (see Slip watch) and comes before the data write. A failed check ends the burst as LOST with 256b data symbols, and the trigger symbol is not written. After a passed check the trigger symbol counts as data symbol 256b, and the payload test follows as for any data symbol.

The check is never made when the trigger symbol does not arrive. If the next job of the context is void, or an abort comes first, the burst ends as OVERRUN with 256b data symbols, the block unchecked and the slip field 0.

A block that fails holds a timing or carrier slip somewhere between it and the previous check, so no data symbol after that check can be trusted, and the burst ends as LOST rather than as OK with a wrong stretch of data. A block at another rotation fails even when its c0 stays below the pilot threshold. A BPSK slip of 180 degrees after the third pilot symbol, for example, gives c0 = 40 at r = 2, which would otherwise pass and leave every later data symbol inverted in an OK record. For OQPSK the other alignment is a half-symbol slip. A rotation cannot undo it, and at offset 0 the pilot correlation still reaches about half its nominal value, above the loss threshold, so without rule 1 such a burst ended as OK with about half its bits wrong (``curves``).

Slip watch
^^^^^^^^^^

A payload of 256 data symbols or fewer has no pilot block, and nothing checks the data after the last block of a longer one. Frame sync therefore watches the timing of a locked burst and ends it as LOST when the timing slides. Each symbol beat carries its index n and the tau its step started from (see Symbols out). While the timing holds, ``tau - 2^18 n`` moves only by the loop's small corrections, so frame sync keeps that difference as a reference and tests how far it has moved.

- The reference ``W = tau - 2^18 n mod 2^32`` is taken on the beat that takes the UW, and again on the trigger beat of every passed pilot check.
- Every later symbol beat of the context forms ``e = tau - 2^18 n - W mod 2^32`` as a 32-bit signed value. Pilot symbols and trigger beats are included. Job-end beats and tokens are not.
- A beat with ``e > 98304`` or ``e < -98304`` ends the burst as LOST. The bound is 1.5 MF samples (3/8 symbol).

On a symbol beat after lock the watch is tested first, before the pilot check and before the data write and payload test. A trigger beat is therefore tested against the reference from before its check, and a passed check then takes the new reference from that same beat. The beat that takes the UW is not tested, so a payload of one symbol is never tested. A burst that has finished is not tested again, because frame sync drops the later beats of a finished context until its next init, as it does for every finish.

A burst ended by the watch holds the data symbols written before the failing beat, as a burst ended by a failed pilot block does. The symbol of the failing beat is not written, the slip field is 0, and the timestamp, rotation, frequency and Es/N0 are those of any locked burst. Per context frame sync keeps W (32 bits) in one more state word. Only bits 13:0 of n enter ``2^18 n mod 2^32``, so the test is a 32-bit three-input sum and a compare with a constant, which fits one pipeline stage.

The bound is derived from the loop design. Between two references tau moves by the symbol clock offset and by the jitter of the timing loop, while a slide of half a symbol moves it by 131,072. A clock offset of 100 ppm moves tau by 26 units per step, at most 7,072 (0.108 MF samples) over the 272 steps between two references. The reference at lock carries the jitter of the acquisition loop and every later beat that of the tracking loop. For a loop of noise bandwidth Bn T on a detector of gain K per MF sample and output variance var(et), the timing variance is ``2 Bn T var(et) / K^2``. On random data the zero-crossing detector gives an output only on the symbols whose rail changes sign, half of them. Each such output carries the noise of one component, ``4096^2 / (2 Es/N0)`` in every mode, and the intersymbol interference of the pulse at the midpoint, ``0.0597 A^2`` for the rail amplitude A. The worst case is BPSK at the lowest Eb/N0 of the runs, 4 dB (Es/N0 2.512), with the data gain K = 1340 and Bn T of 0.0159 in acquisition and 0.0089 in tracking (Loop gains):

.. code-block:: text

   var(et)           = (4096^2 / (2 * 2.512) + 0.0597 * 4096^2) / 2   = 2.171e6
   var(et) / K^2     = 2.171e6 / 1340^2                               = 1.209 MF^2
   sigma^2 at lock   = 2 * 0.0159 * 1.209                             = 0.0384 MF^2
   sigma^2 tracking  = 2 * 0.0089 * 1.209                             = 0.0215 MF^2
   sigma of e        = sqrt(0.0384 + 0.0215)                          = 0.245 MF
   bound             = 0.108 + 4.85 * 0.245                           = 1.296 MF

We round this up to 1.5 MF samples (98,304, 3/8 symbol). The linear figure leaves out decision errors, and the UW has only 11 transitions, so the jitter at lock is larger than the loop's steady state. A symbol-level simulation of the loop, with the UW, the registers and shifts of the text and coloured noise, gave 0.28 MF rms for e in the first reference period at 4 dB, and 4.85 times that is 1.47 MF. Most of the variance of e comes from the one reference taken at lock, so the values of e within a reference period are not independent, and 4.85 sigma is taken per reference period (below 1e-4 for Gaussian jitter, against several hundred checks per burst). The same simulation ended 22 to 28 of 8,000 right BPSK bursts at 4 dB as LOST with a bound of 1.0625 MF samples and 1 to 5 with 1.25. QPSK and OQPSK give a smaller sigma, 0.200 MF with K = 1895. A slide of the loops to the next symbol passes half a symbol on the way and is still seen.

The watch cannot see every error run that starts after lock:

- A jump of the received signal by half a symbol leaves the OQPSK loops where they are, on the other pairing, so tau does not move (``model-decode-oqpsk-timing-step``, a known issue). Only a pilot block sees it.
- An OQPSK lock in the wrong pairing needs no later timing motion, and neither does a carrier slip of a quarter turn, such as the QPSK slips at 4 dB.

Record unit
-----------

Each context owns a 2,048-entry region of the record SRAM, one byte per symbol (I in the low nibble). Frame sync writes symbols as they are decided. A finish (OK, LOST, NO_UW from frame sync, OVERRUN from an abort or a void job) goes into a queue. The first finish of a context wins and later ones are dropped until its next init. Records are sent one at a time from the queue, header then soft values, and the context is released after the last word is accepted.

Idle control
------------

The unit domains, the register banks, the RAM enables, the wake-up terms and the assertions below are built. ``cbd_idle_ctrl`` holds the gates of the ``sched``, ``front``, ``back``, ``sync``, ``record`` and ``alloc`` domains, and the scanner holds the gates of ``scan``, ``engine``, ``fft`` and ``bins``. Every bank has its own gate fed from ``clk_i`` (the units on a domain clock take it as ``free_clk_i``), and ``cbd_top`` drives ``test_en_i`` of every gate from ``gate_test_en``. The ring runs on ``clk_i``.

We hold the idle power requirement with the band arriving at the nominal 76.8 ksps. ``make power`` simulates the netlist of ``make synth`` and reads the dumps in OpenSTA at the typical corner (1.20 V, 25 C). The empty band is samples 1,024 to 2,943 of ``test-top-capacity``, before its first burst starts, and the 32-burst load is 256 samples of the same test from 1,024 samples after all 32 contexts are busy. The empty band draws 1.77 mW against 15.96 mW for the load, which is 11.1% where the limit is 20%. The noise test, whose samples arrive at about 64 cycles per sample, thirteen times the nominal rate, gives 4.35 mW (27.2%) over the same window. That is a stress figure and is not held to the limit.

================  ==========  ==========  =========================================================
Unit              Empty band  Load        Main part of the empty band
================  ==========  ==========  =========================================================
ring              0.57 mW     0.59 mW     the 158 flops on ``clk_i``
front             0.29 mW     3.05 mW     the clock pins of its bank gates
scanner           0.29 mW     0.29 mW     its flops, in the engine phases of each frame
register file     0.17 mW     0.17 mW     its flops on ``clk_i``
record unit       0.13 mW     0.13 mW     the clock pins of its bank gates
scheduler         0.10 mW     1.80 mW     the clock pins of its bank gates
back              0.09 mW     8.19 mW     the clock pins of its bank gates
other units       0.07 mW     1.52 mW     the allocator's bank gates
================  ==========  ==========  =========================================================

Every gate cell takes ``clk_i`` on its clock pin whether it is open or not, so the 702 gates draw about 0.7 mW of the empty band. Gating could still save the following, which is not built:

- the scanner's FFT registers, which take every edge of the load and butterfly phases, gated by phase;
- the replay stores of the bin pass (``below_q`` and ``above_q``, 440 flops), which are written only in the first and last slots but take every edge of the phase;
- the ring's flops on ``clk_i``, which run whether a sample arrives or not.

The gates were placed with an earlier form of ``make power``, which mapped RTL activity onto the netlist by name and took the noise test as the empty band, so its figures are stress figures. With the unit domains alone the register file (6.5 mW, then on ``clk_i``) and the scanner (7.2 mW) drew nearly all of it. Gating every register bank took the load down by more than half, while the scanner kept 6.7 mW of the empty band (5.2 mW in its flops). In the noise test the engine runs for about half of the cycles, and all of its 2,421 flops took every edge of the engine clock for the whole frame, although the FFT (496 flops) and the bin pass (1,788 flops) work one after the other, for about 4,200 and 1,300 cycles. We therefore split the engine clock. The FFT and the bin pass each get a domain of their own (``fft`` and ``bins``), opened only in their own phase, and ``engine`` keeps the engine state, the frame registers and the FFT RAM. The split took the scanner's share of that figure from 6.7 to 3.5 mW.

A single burst at the live edge needs one job of about 700 cycles every 64 samples, that is every 53,333 cycles at the nominal rate, and the scanner works about 5,700 of every 106,667 cycles. We therefore gate each unit by its own work and each register bank by its own writes, not the whole pipeline by the busy set.

Every gate is a ``cbd_clock_gate`` fed directly from ``clk_i``, so no gate drives another and every gated clock has the same insertion depth. The gate latches its enable while ``clk_i`` is low, so an enable that is high in cycle n lets through the rising edge that ends cycle n. The ring, the reset synchronizer, the APB ready and the enable logic itself stay on the free-running clock. Synthesis inserts no gates of its own. ``cbd_top`` drives ``test_en_i`` of every gate from one net, ``gate_test_en``, tied low. It is not a port, and the open runs force it high from the testbench (see "Assertions").

Unit domains
~~~~~~~~~~~~

A unit domain holds all flops of a unit except its gated banks. Its enable is the OR of every valid and pulse that enters the unit and of the unit's own active term, all taken in the same cycle. The active term is high while the unit holds any work: an accepted token or beat not yet passed on, a ring read not yet answered, an output valid not yet taken, a pulse or event register that must return to zero, or a state other than idle. The enables are formed in ``cbd_idle_ctrl``, except those of the scanner and the allocator, which are formed in their own modules. Every enable is a function of flops alone (see "Wake-up").

=============  ==========================================  ================================================================
Domain         Flops                                       Enable
=============  ==========================================  ================================================================
``sched``      ``cbd_scheduler`` control and status        ``|busy_q``, ``init_valid``, ``retire``, ``finishing``
``front``      ``cbd_front``, ``cbd_front_lane``           ``job_valid``, ``freq_update``, ``front_active``
``back``       ``cbd_back``, ``cbd_matched_filter``,       ``front_valid``, ``lock``, ``back_active``
               ``cbd_timing``, ``cbd_carrier``
``sync``       ``cbd_frame_sync``, ``cbd_esn0``            ``back_valid``, ``sync_active``
``record``     ``cbd_record_out``                          ``rec_write``, ``sync_init``, ``finish_valid``, ``record_active``
``scan``       ``cbd_scanner`` frame control, peak FIFO    ``tick_near``, ``scan_active``
``engine``     scanner frame registers and FFT RAM         ``start``, ``busy_q`` (as built)
``fft``        ``cbd_scanner_fft``                         ``start``, ``engine_q == EngineFft``
``bins``       ``cbd_scanner_bins``, ``bins_product_q``    ``fft_done``, ``engine_q == EngineBins``
``alloc``      ``cbd_allocator`` control                   ``peak_valid``, ``last_word``, ``alloc_active``
=============  ==========================================  ================================================================

``last_word`` is ``m_axis_tvalid_o && m_axis_tlast_o``, high while the last word of a record is offered. The release (``release_valid``) is that term ANDed with ``m_axis_tready_i``, so ``last_word`` covers it without the port. The scheduler needs no release term, because a release always names a context in its busy set (``release_busy_a``), so ``|busy_q`` is high in that cycle.

The active terms are:

==================  =========================================================================================================
Signal              High when
==================  =========================================================================================================
``front_active``    ``slot_used_q != 0`` or ``request_count_q != 0`` or ``queue_count_q != 0``, or the lane is not idle (a state other than ``LaneIdle`` or a valid flag in its B, M, C or R stage), or ``update_q`` or ``add_q``
``back_active``     ``st_q != StIdle`` or ``out_valid_q`` or ``freq_we_q`` (``cbd_carrier_estimate``) or the matched filter is busy
``sync_active``     ``state_q != StIdle`` or the Es/N0 engine is busy, or any of ``lock_q``, ``retire_q``, ``finishing_q``, ``init_q``, ``rec_write_q``
``record_active``   ``send_state_q != SendIdle`` or ``order_count_q != 0`` or ``row1_pending_q`` or ``flush_q`` or ``item_valid_q`` or ``out_count_q != 0``
``scan_active``     ``pending_q`` or ``busy_q`` or ``peak_count_q != 0``
``alloc_active``    ``state_q != StIdle`` or ``token_valid_q`` or ``events_q != 0`` or ``aged_q`` or ``expiring_q != 0``
==================  =========================================================================================================

The estimator, the CORDIC and the divider of the back only run while ``st_q`` is in a job state (``back_quiet_a`` checks it), so they need no term of their own. ``item_valid_q`` holds a record word between its RAM read and the output queue. ``aged_q`` and ``expiring_q`` are set at the edge that ends ``StAge``, when the state is already back in ``StIdle``, and the next edge must form the start figures and the expired count from them.

The finish valid of frame sync is the state ``StFinish``, so ``state_q != StIdle`` keeps frame sync open while a finish waits. It can wait, because the record unit drops ``finish_ready_o`` in the cycle after it takes a fresh finish, while ``row1_pending_q`` writes the second header row. ``flush_q`` writes a completed word to the record RAM in the cycle after the fourth soft value of that word, when frame sync may have sent nothing more.

The scanner has one ``busy_q``, a flop of its frame control in the ``scan`` domain. The engine enable reads it, and it is covered by the scan enable, because ``start`` needs ``pending_q``. The ``fft`` and ``bins`` enables imply the engine enable (see "Scanner engine"). The scanner's ``tick_i`` is the ring's ``frame_tick``, which has ``s_axis_tvalid_i`` in its cone. The scan enable takes ``tick_near`` in its place, which is high while the write count is 124 to 127 modulo 128. It covers the tick (count 127), and it also clocks the two cycles before the tick, in which the frame control forms the frame number of the tick from the count (``frame_low_q``, ``count_frame_q``). At the nominal rate the term holds the domain open for about 3% of the cycles.

A token in flight is always covered. Between two units it is a valid that opens the receiver, and a valid held against a low ready keeps the sender's active term high. Inside a unit it is an accepted token in the active term. A record write or an init pulse from frame sync opens the record unit in the cycle of the pulse, and a record in the queue or on ``m_axis`` keeps it open until the cycle in which the last word is accepted. A sender of a pulse stays open for the cycle after it, because its pulse register must return to zero on a clocked edge.

The scheduler must compare the write count with every busy context's read position, so it runs in every cycle in which any context is busy. With 32 contexts at the live edge the front, back and frame sync are open for about 41% of the cycles, and with one context for about 1.3%.

``STATUS[0]`` keeps its definition in ``interface.rst``. ``cbd_idle_ctrl`` forms it from the terms of today's pipeline enable (the scheduler's busy and in-flight sets, the record unit's busy output and the allocator's init valid), which no longer drive a gate.

Scanner engine
~~~~~~~~~~~~~~

The engine runs one frame at a time, first the FFT and then the bin pass. ``engine_q`` is ``EngineFft`` from the edge after ``start`` to the edge that ends ``FftDone``, and ``EngineBins`` from there to the edge that ends ``BinsDone``. Each half is therefore clocked from the cycle its start arrives until it is back in its idle state, and only then.

``fft_done`` is the decode of the FFT's ``FftDone`` state (``state_q == FftDone``), not a register. ``FftDone`` lasts one cycle, the last one with ``engine_q == EngineFft``. In that cycle the ``fft`` gate passes the edge that returns the FFT to ``FftIdle``, and ``fft_done`` opens the ``bins`` gate for the edge that takes the bin pass to ``BinsMark``. The bin pass's done (``frame_event_o``) is likewise the decode of ``BinsDone``. A done held in a register would still be high in the next cycle, behind the closed gate, and would start the bin pass again at the next edge of ``bins``.

The engine's frame registers are written at the edge that ends the ``start`` cycle, which the engine gate passes because ``start`` is in its enable. They hold until the end of the bin pass (``frame_held_a``).

=================  =============================  ==========================================================
Register           Value for the frame            Read by
=================  =============================  ==========================================================
``frame_q``        frame number f                 the FFT (first sample) and the bin pass (marker and peaks)
``settings_q``     register snapshot of the tick  the bin pass
``frame_learn_q``  L, from ``learn_q``            the bin pass
``frame_slot_q``   history slot, from ``slot_q``  the bin pass
=================  =============================  ==========================================================

The bin pass takes its per-frame values from these registers alone. The learning restart is kept in frame control. A late frame or a tick with the enable clear clears ``learn_q`` in the ``scan`` domain, which is open at every tick and while a frame is pending. The restart reaches the bin pass only as L = 0 in ``frame_learn_q`` at the next ``start``. The history slot is ``slot_q``, a count of started frames that a restart does not clear. With L = 0 the bin pass counts the stored moving sum as zero, and with L below 4 it counts the oldest history entry as zero, so it clears nothing of its own at a restart. Its history and record RAMs hold the per-bin values from frame to frame and are written only by the bin pass. Frame control writes no register of the FFT or of the bin pass, so no such write can be lost behind their closed gates.

One 17 x 17 bit multiplier (``mul_p``, combinational, in ``cbd_scanner``) serves both halves. ``engine_q`` selects the bin pass's operands in ``EngineBins`` and the FFT's otherwise, so the FFT owns the multiplier in every cycle in which ``fft`` is open. Every register around the multiplier is written and read by one half only, and it takes that half's clock:

=================================  ======  ===========================================  =============================================================
Register                           Clock   Written                                      Read by
=================================  ======  ===========================================  =============================================================
``engine_q``                       engine  at ``start``, ``fft_done`` and ``BinsDone``  the operand select
``queue_q``                        fft     at a ring response                           the multiplier while loading
``hann_q``                         fft     at ``start`` and at each windowed sample     the multiplier while loading
``b_q``, ``cosine_q``, ``sine_q``  fft     in butterfly phase 2                         the multiplier in the butterfly phases
``windowed_i_q``                   fft     in the I cycle of a sample, from ``mul_p``   the FFT RAM write in the Q cycle
``product_q`` of the FFT           fft     in every butterfly cycle, from ``mul_p``     the twiddle sums of the FFT
``read_xr_q``, ``read_xi_q``       bins    in phase 0 of a slot                         the multiplier (``read_xr_q`` in phase 1, else ``read_xi_q``)
``bins_product_q``                 bins    at every edge of ``bins``, from ``mul_p``    the bin pass in phases 2 and 3 of a slot
=================================  ======  ===========================================  =============================================================

The FFT takes ``mul_p`` in the cycle of its own operands and never reads ``bins_product_q`` (``fft_product_a``). The bin pass reads ``bins_product_q`` only in phases 2 and 3 of a slot (``square_q`` and ``hand_power_q``), and there it holds the product of the bin pass's operands of the cycle before, loaded at an edge of ``bins`` in ``EngineBins`` (``bins_product_a``). The edge that ends ``FftDone`` loads a product of the FFT's operands, which the bin pass never reads.

Counter and interrupt events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each event that ``cbd_regs`` counts is either a register of its sender or a combinational function of its sender's state.

===========================  ==================  =======================================  =====================================================
Event                        Sender              Kind                                     Counters and interrupt bits
===========================  ==================  =======================================  =====================================================
``events_q``, ``expired_q``  ``cbd_allocator``   register, one cycle                      ``CNT_PEAKS``, ``CNT_DETECT``, ``CNT_MERGE``,
                                                                                          ``CNT_OOB``, ``CNT_DROP``, ``CNT_IGNORED``,
                                                                                          ``CNT_TONE_FULL``, ``CNT_EXPIRED``, ``IRQ_STATUS[0]``
``frame_event_o``            ``cbd_scanner``     combinational, from the engine state     ``CNT_FRAMES``
``late_event_o``             ``cbd_scanner``     combinational, from frame control        ``CNT_SCAN_LATE``, ``IRQ_STATUS[3]``
``record_o``                 ``cbd_record_out``  combinational, from ``m_axis_tready_i``  ``CNT_REC_OK``, ``CNT_REC_LOST``, ``CNT_REC_NOUW``,
                                                                                          ``CNT_REC_OVR``, ``CNT_SLIP``, ``WORST_CATCHUP``,
                                                                                          ``IRQ_STATUS[1]``, ``IRQ_STATUS[2]``
===========================  ==================  =======================================  =====================================================

``events_q`` holds the allocator's peak, detection, merge, out-of-band, drop, ignored, tone-full and expired events, and ``expired_q`` the number of entries that expired. ``frame_event_o`` is the bin pass in its ``BinsDone`` state, ``late_event_o`` is ``tick_i && pending_q && !start``, and ``record_o`` is the acceptance of a record's last word. The slip event is ``record_o`` of a record whose header counts a slip (``record_slip_o``). The status and catch-up of a record event come from ``header_q`` and ``catchup_q``, which hold for the whole record. ``expired_q`` is nonzero only together with ``events_q.expired``. The scanner's ``peak_event_o`` is not used, and ``CNT_PEAKS`` counts the allocator's peak event.

An event register is in its sender's active term (``events_q`` in ``alloc_active``), so the edge that returns it to zero is clocked. A combinational event is formed from state that its sender's domain clocks in the same cycle. ``busy_q`` is high in the ``BinsDone`` cycle, ``tick_i`` is in the scan enable, and ``out_count_q != 0`` keeps the record unit open, so each of these events lasts exactly one cycle.

Register banks
~~~~~~~~~~~~~~

A bank is a group of flops that is written in few cycles of its clock. Each bank has its own gate from ``clk_i``. Every bank is written as ``if (write) q <= d;``, so its flops keep their hold multiplexer, and its gate takes an enable that covers the write. That enable is the write itself, or a wider term of flops alone where the write has an input port in its cone. Correctness therefore never rests on a gate. An extra edge finds the bank holding, and the gate only removes edges on which nothing is written. Banks inside a gated unit are still fed from ``clk_i``, and their enable implies the unit's enable.

=================================  ==============  ============================================  ====================================================
Bank                               Bits            Write                                         Gate enable
=================================  ==============  ============================================  ====================================================
``start_q[c]``, ``init_count_q``   96 per context  ``init_hit[c]`` (scheduler)                   the write
``offset_q[c]``                    14 per context  ``init_hit[c] || issue_hit[c]`` (scheduler)   the write
``catchup_q[c]``                   32 per context  ``init_hit[c] || live_hit[c]`` (scheduler)    the write
``token_q``                        301             ``init_fire || issue`` (scheduler)            the write
``word_q[c]``                      32 per context  ``start_init && job_ctx == c``, or ``add_q``  the write
                                                   for context c (front DDS words)
``buffer_q`` rows                  32 per row      ``load_data_q`` for the two rows loaded,      the write
                                                   the accepted decimated sample for its row
                                                   (matched filter)
``tones_q[e]``                     87 per entry    ``entry_write[e]`` (allocator)                the write
``screens_q[k]``                   63 per slot     ``screen_write[k]`` (allocator)               the write
RW register words                  32 per word     ``write`` to that word                        ``write_due_q`` and ``decode_q.word`` of that word
shadow segment words               per word        ``write`` to that word                        ``write_due_q`` and ``decode_q.word`` of that word
active segment table               all             ``seg_commit``                                ``commit_due_q``
tick snapshot                      all             ``frame_tick``                                ``tick_due``
``counters_q[k]``                  32 each         the counter's event or ``cnt_clear``          the event, or ``last_word`` for the record
                                                                                                 counters, ``tick_due`` for ``CNT_SCAN_LATE``,
                                                                                                 or ``clear_due_q``
``worst_catchup_q``                32              ``record_o`` with a larger catch-up, or       ``last_word`` or ``clear_due_q``
                                                   ``cnt_clear``
``irq_status_q``                   4               any interrupt event, ``IRQ_STATUS`` write     ``events_q.drop``, ``last_word``, ``tick_due``,
                                                                                                 or ``write_due_q`` for ``IRQ_STATUS``
scanner peak FIFO row              83 per row      push into that row                            the write
flop RAM row                       one word        write of that row                             the write
=================================  ==============  ============================================  ====================================================

The allocator forms ``entry_write[e]`` from the step that changes entry e: the apply step for the matched or the free entry (for a screened peak, only the entry whose last sighting it refreshes), the release step for an entry that tracks the released context, and the age step for every entry that is not free. It forms ``screen_write[k]`` from the load of screen k and, while screen k is in use, the age step.

``buffer_q`` is the matched filter's window of 80 words (the 64 samples kept per context and the 16 of the job). The history of all contexts is the 1P 2048x64 macro ``u_history``, which falls under the RAM rule below. Flop RAM rows are the rows of the ``cbd_sram_1p`` and ``cbd_sram_2p`` arrays of 4,096 bits or less, which are built in flops in both builds. Both wrappers build each such row as a ``cbd_ram_row``, which holds the row's gate, its hold of the write and its hold check. A larger array is a macro in the macro build and only stands in for it in the flop build, so its rows take no gates there. With gates on those rows ``test-top-moderate`` had not finished after ten minutes and held about 3 GB, where it takes well under a minute.

A unit on the pipeline clock has a second clock port, ``free_clk_i``, which ``cbd_top`` ties to ``clk_i`` and which feeds its bank gates and those of its flop RAMs.

``tick_due`` is the ring's flag that the next accepted sample is a tick, taken from the sample count alone. ``write_due_q``, ``commit_due_q`` and ``clear_due_q`` are set in ``cbd_regs`` at the end of an APB setup phase. ``write_due_q`` marks a write that will end without ``pslverr_o``, and the other two mark a write of bit 0 set to ``SEG_COMMIT`` and ``CNT_CLEAR``. ``cbd_regs`` already decodes the word and the error, the ``PILOT`` balance rule included, into ``decode_q`` at that edge. APB4 holds the request stable into the access phase (``apb_stable_a``), so these flops cover the write, and zero wait states are kept.

RAM enables
~~~~~~~~~~~

Every macro is clocked by its unit's clock. A 1P macro's ``A_MEN`` is high only in a cycle that reads or writes it (``A_REN`` or ``A_WEN``). A 2P macro writes through port A and reads through port B, so ``A_MEN`` equals ``A_WEN`` and ``B_MEN`` equals ``B_REN``, and each is high only in a cycle in which its port is used. Both ports take the unit's clock. The level ``pipe_ram_enable`` and the ``ram_enable_i`` ports are removed. An access on either port implies the enable of its domain, so a macro never sees an access on an edge that its gate holds back.

Wake-up
~~~~~~~

The wake-up latency of every domain and bank is zero cycles. Every enable term is a flop output or a short function of flop outputs, and it must meet the setup time of the gate's latch within the cycle. The macros have no sleep mode, so a gated macro needs no wake-up time.

No enable has an input port in its cone. Each place where a port would have entered an enable in the same cycle takes a term of flops alone that covers it, and the bank's hold multiplexer or the unit's own logic makes the exact selection:

===============================  =============================================  ======================  =====================================
Enable                           Port term                                      Input delay, max / min  Flop term used
===============================  =============================================  ======================  =====================================
``alloc``                        ``m_axis_tready_i`` through ``release_valid``  6.25 / 0.20 ns          ``last_word``
``sched``                        ``m_axis_tready_i`` through ``release_valid``  6.25 / 0.20 ns          none, ``|busy_q`` covers the release
``scan``                         ``s_axis_tvalid_i`` through ``frame_tick``     4.69 / 0.20 ns          ``tick_near``
record event banks               ``m_axis_tready_i`` through ``record_o``       6.25 / 0.20 ns          ``last_word``
tick snapshot                    ``s_axis_tvalid_i`` through ``frame_tick``     4.69 / 0.20 ns          ``tick_due``
late-frame event banks           ``s_axis_tvalid_i`` through ``late_event_o``   4.69 / 0.20 ns          ``tick_due``
RW and shadow segment words      ``psel_i``, ``penable_i``, ``pwrite_i``        6.25 / 0.20 ns          ``write_due_q`` and ``decode_q.word``
``IRQ_STATUS`` write             ``psel_i``, ``penable_i``, ``pwrite_i``        6.25 / 0.20 ns          ``write_due_q`` and ``decode_q.word``
active segment table             the same and ``pwdata_i[0]``                   6.25 / 0.20 ns          ``commit_due_q``
every counter (clear)            the same and ``pwdata_i[0]``                   6.25 / 0.20 ns          ``clear_due_q``
===============================  =============================================  ======================  =====================================

The record event banks are the four record counters, ``worst_catchup_q`` and ``irq_status_q``. The input delays are the maximum and minimum of ``syn/cbd_top.sdc`` on the 15.625 ns clock, with a setup uncertainty of 0.15 ns and a hold uncertainty of 0.05 ns. They now bound data paths only, as today. An enable that takes a port term later must meet the latch setup at its gate's clock pin with the input delay of that port.

If a flop-driven domain enable does not meet timing and is registered instead (``en_q``, from the domain's valid and active terms), every ready that the domain drives is qualified with it (``ready_o = ready_int && en_q``). A token offered while ``en_q`` is low then waits one cycle at that stage and is taken on an edge that the gate passes. Both are flops, so the qualification costs no timing. Pulses into the domain are never held off, so they stay in the gate enable in the same cycle (``en_q || pulse``) and also feed ``en_q``. A bank enable cannot be registered, because its write falls in the same cycle. A bank whose enable misses timing takes a wider term with fewer levels (``busy_q[c]`` for the per-context banks of the scheduler, for example), and its hold multiplexer keeps the write exact.

Special cases
~~~~~~~~~~~~~

- **Init token as a domain closes.** No domain has a closing state. Its enable is evaluated in every cycle from that cycle's signals. If the last busy context is released at edge n, ``|busy_q`` is low from cycle n + 1. An init token whose valid is high in cycle n + 1 opens ``sched`` in that cycle, and edge n + 1 takes it, as it would without gating. The front opens in the next cycle from ``job_valid``.
- **Release while a record is sent.** The record unit stays open while ``m_axis_tvalid_o`` is high, also under back-pressure. ``last_word`` opens ``alloc`` in every cycle in which the last word is offered, so the release and its sample count are taken in the cycle the word is accepted. ``sched`` is open because the context is still busy in that cycle. From the next cycle the context is idle, and ``record`` stays open only if another finish is queued. The retire and the finishing pulse of a context come no later than its finish, so neither follows its release.
- **Event as its sender goes idle.** When the last peak of a frame confirms a tone with no free context, ``events_q.drop`` is set at the edge that returns the allocator to ``StIdle``. ``events_q != 0`` keeps ``alloc`` open for the next edge, which clears it, so ``CNT_DROP`` counts the drop once.
- **Reset in the middle.** Every flop that feeds an enable has an asynchronous reset, so all enables fall as soon as ``rst_n`` falls, without a clock, and all domains and banks close. If ``rst_n`` falls within the setup and hold window of a gate's latch next to a rising edge, the gated clock can carry a runt pulse while the macro enables, write enables and addresses are themselves falling to their reset values. A macro can then write any word with any data, and a flop without reset can take any value. Flops with a reset are held in it. No result depends on those values, because RAM contents are not kept across reset (see the reset rule of ``interface.rst``) and every unit clears the context state it needs at the init token. After reset the domains stay closed until their first work arrives.

Assertions
~~~~~~~~~~

These checks are part of the gating and run in every simulation that has assertions. The bank checks belong to the register banks and are not built yet.

Every check below is sampled on ``clk_i``, which the units on a domain clock take as ``free_clk_i``. This matters most for the quiet checks. Their antecedent holds in every cycle in which the unit's gate is closed, so on the unit's own clock they would see no edge in exactly the cycles they must check, and could fail only in the runs with the gates forced open. On ``clk_i`` a valid, pulse or RAM enable left high behind a closed gate fails the unit's quiet check in the first closed cycle of a gated run.

==================================  ==================  ====================================================================================
Assertion                           Module              Property
==================================  ==================  ====================================================================================
``pipeline_closed_idle_a``          ``cbd_top``         with no context busy and no init, retire, finishing or release, the ``sched``,
                                                        ``front``, ``back``, ``sync`` and ``record`` enables are low
``<channel>_clocked_a``             ``cbd_top``,        every transfer, pulse and event of the channel table below falls in a cycle in
                                    ``cbd_scanner``     which the sender and the receiver (domain or bank) are enabled
``<unit>_quiet_a``                  each gated unit     with the active term low and no input valid or pulse, the unit gives no RAM enable,
                                                        no output valid, no pulse and no event, and its active term is low in the next
                                                        cycle (``scan``, ``alloc``, ``fft`` and ``bins`` included)
``<bank>_in_domain_a``              each gated unit     a bank enable or RAM enable implies the enable of the unit's domain
``<bank>_write_covered_a``          each bank           the bank's write implies its gate enable
``<bank>_hold_a``                   each bank           in a run with the gates open, a bank whose write is low keeps its value
``<unit>_hold_a``                   ``cbd_top``,        in a run with the gates open, a unit whose enable is low keeps its outputs and its
                                    ``cbd_scanner``     active term
``<unit>_ready_enabled_a``          each unit with a    a transfer into the unit falls in a cycle with ``en_q`` high
                                    registered enable
``reset_closed_a``                  ``cbd_top``         while ``rst_n`` is low every enable is low
``fft_product_a``                   ``cbd_scanner``     while ``fft`` is open the FFT takes the product of its own operands of that cycle
``bins_product_a``                  ``cbd_scanner``     where the bin pass reads ``bins_product_q``, it holds the product of the bin
                                                        pass's operands of the cycle before, loaded with ``bins`` open in ``EngineBins``
``frame_held_a``                    ``cbd_scanner``     the engine's frame registers hold from the edge after ``start`` to the end of
                                                        the bin pass
==================================  ==================  ====================================================================================

=============================  ==========================  ====================================================
Channel assertion              From, to                    Signals
=============================  ==========================  ====================================================
``init_clocked_a``             allocator, scheduler        ``init_valid``, ``init_ready``
``job_clocked_a``              scheduler, front            ``job_valid``, ``job_ready``
``fetch_clocked_a``            front, ring                 ``fetch_req_valid``, ``fetch_req_ready``, ``fetch_rsp_valid``
``scan_read_clocked_a``        scanner FFT, ring           ``scan_req_valid``, ``scan_req_ready``, ``scan_rsp_valid``
``front_beat_clocked_a``       front, back                 ``front_valid``, ``front_ready``
``freq_update_clocked_a``      back, front                 ``freq_update``
``back_beat_clocked_a``        back, frame sync            ``back_valid``, ``back_ready``
``lock_clocked_a``             frame sync, back            ``lock``
``retire_clocked_a``           frame sync, scheduler       ``retire``
``finishing_clocked_a``        frame sync, scheduler       ``finishing``
``rec_write_clocked_a``        frame sync, record unit     ``rec_write``
``sync_init_clocked_a``        frame sync, record unit     ``sync_init``
``finish_clocked_a``           frame sync, record unit     ``finish_valid``, ``finish_ready``
``release_clocked_a``          record unit, allocator      ``release_valid``
                               and scheduler
``peak_clocked_a``             scanner, allocator          ``peak_valid``, ``peak_ready``
``tick_clocked_a``             ring, scanner and snapshot  ``frame_tick`` into ``scan`` and into the snapshot bank
``alloc_events_clocked_a``     allocator, registers        ``events_q`` into their counter and interrupt banks
``scan_events_clocked_a``      scanner, registers          ``scan_frame_event``, ``scan_late_event``
``slip_clocked_a``             record unit, registers      ``slip``
``record_event_clocked_a``     record unit, registers      ``record_event``
``fft_done_clocked_a``         FFT, bin pass               ``fft_done``
``push_clocked_a``             bin pass, peak FIFO         ``push_valid``
``bins_done_clocked_a``        bin pass, frame control     the bin pass's done (``frame_event_o``)
=============================  ==========================  ====================================================

The ring and the APB side of ``cbd_regs`` stay on ``clk_i`` and count as enabled in every cycle.

The scanner's engine counts as enabled for a channel only where the half that drives it is enabled too. ``scan_read_clocked_a`` holds the ring reads against the ``engine`` and ``fft`` enables, and ``scan_events_clocked_a`` holds the frame event against ``engine`` and ``bins``. The last three channels of the table lie inside the scanner. They, the quiet checks of ``fft`` and ``bins`` and ``fft_ram_in_domain_a`` (an FFT RAM access by either half implies that half's enable and the engine enable) are in ``cbd_scanner``, which has ``engine_q`` and ``clk_i``, so they are sampled in every cycle and not only on the edges that a gate passes.

A channel check holds each valid, not only each transfer, against both enables, because a valid held against a low ready keeps its sender's active term high. The hold checks catch a beat or a write that a closed gate would lose. They can only fail in a run that forces ``gate_test_en`` high, which ``test-top-capacity-open``, ``test-top-noise-open``, the ``test-top-banks-open-*`` runs and the last pass of ``test-regs`` do from the testbench. The bank hold checks are compiled only in the bank runs (``CBD_GATES_OPEN``), because the checks on every bank and flop RAM row took about two fifths of the CPU time of ``test-top-moderate``. The records and counters of the open runs must match the model as in the gated runs, and the records of the first two must equal those of the gated run word for word, so a result that depends on a gate shows there. A bank whose gate takes the write itself has no ``<bank>_write_covered_a``, because that check could not fail. The allocator checks instead that ``entry_write[e]`` is high in every step in which the next-state logic changes entry e (``tone_entry_write_complete_a``). ``cbd_top`` checks that the banks of the scheduler, the front and the matched filter open only while their unit's domain is open (``<unit>_banks_in_domain_a``), and the allocator does the same for its tone entries. Cover points in ``cbd_top`` mark an init token in the cycle after the last release, a release while frame sync offers another finish, a finish refused by the record queue, a DDS update and a lock pulse while their receiver is inactive, and a reset while a record is sent. The simulator reports no cover results, so no test counts them there. ``test-top-wake`` reaches the first case by construction and checks it.

Cycle budget
------------

Two lanes of two multipliers do one real-by-complex MAC per cycle each.

=================================================  ===========  ===========
Stage, per 64-sample job                           4,800 baud   2,400 baud
=================================================  ===========  ===========
front: mixer, decimator, history and state         672          672
back: MF, history, Farrow, derotation, loops       688          640
pipeline rate                                      688          672
cycles per input sample, 32 contexts               344          336
speed with all 32 backlogged                       2.42x        2.48x
=================================================  ===========  ===========

Clock gating adds no cycle, because every domain opens in the cycle its work arrives (see "Wake-up"). A domain that closes between two jobs of a context reopens when the next token is offered, and the stage counts above hold unchanged. If a domain enable does not meet timing and is registered instead, the domain's readies wait for the registered enable, and a token waits one cycle at that stage. With all four stages registered a job takes four more cycles, which gives 692 cycles at 4,800 baud, 346 cycles per input sample and 2.41 times real time with 32 contexts. Pulses must keep same-cycle enables in every case, because they are never held off.

Frame sync takes 2 cycles per symbol beat, and 6 for a beat that is searched or triggers a pilot check (take, correlate, rotate, rank, decide). The beat that takes the UW adds 1 cycle and waits about 76 cycles for the Es/N0 estimate. Loading and storing the 10 state words of a context adds 11 and 10 cycles per job. A job with loop steps only takes 631 cycles at 2,400 baud for its 8 steps, so frame sync keeps pace as long as it needs no more than about 78 cycles per step. In ``test-frame-sync`` (default build) jobs of four symbols took 34 cycles on average and 119 at most, and the longest were jobs that take the UW.

The frequency estimate adds 16 complex MACs per symbol for window symbols 16 to 31 only. Those jobs take up to 718 cycles at 4,800 baud (three per burst) and 677 at 2,400, and a job with loop steps only takes 679 and 631 (``test-back-4800``, ``test-back-2400``). The scanner takes about 4,200 cycles for the FFT and about 1,300 for the bin pass per frame, against 8,192 cycles per frame at 64 cycles per sample, the guaranteed scanner rate with up to 4 demodulating contexts. With 32 the rate is 416 cycles per sample (53,248 cycles per frame), which leaves room for 32 allocations in one frame, each of which holds the bin pass while its init token waits for one or two front jobs.

Until the timing is set, the four sums and nu0 take the first two of the back's estimate words, which are free once the loops run, and the set flag takes a spare bit of the base words. A job before the set therefore loads and stores 12 words instead of 10 and takes 681 cycles at 4,800 baud and 633 at 2,400. A job that closes a timing window also runs the CORDIC twice before its job-end beat and takes 715 and 669 cycles. There is one such job in every four before the set at 4,800 baud and one in eight at 2,400, and the set comes within 24 steps of the preamble start, so a burst has at most about six of them at 4,800 baud, where they run over the 688-cycle stage figure as the frequency-estimate jobs do. At 2,400 baud they stay within the pipeline rate of 672. The figures are from ``test-back-4800`` and ``test-back-2400``.

The start estimate is ``128 (first - 3) - guard`` and allocation comes no earlier than the tick of frame f (sample ``128 f + 255``), so the backlog at allocation is at least ``128 (f - first) + 640 + guard`` samples. A carrier seen in every frame is confirmed at ``f - first = C - 1``. With the default guard of 256 this gives:

====================================  =================  ==========================
Confirmation                          backlog, samples   time to clear
====================================  =================  ==========================
4,800 baud, C = 10                    2,048 (26.7 ms)    18.8 ms at 2.42x
4,800 baud near 2,400 baud, C = 14    2,560 (33.3 ms)    23.5 ms at 2.42x
2,400 baud, C = 16                    2,816 (36.7 ms)    24.8 ms at 2.48x
``f - first = 23``                    3,840 (50.0 ms)    35.2 ms and 33.8 ms
====================================  =================  ==========================

The 40 ms target therefore holds for a ``GUARD`` of up to 778 samples. A larger guard moves the start estimate back, and at the start clamp (``128 f - 7424``) the backlog reaches 7,680 samples, about 70 ms to clear at 4,800 baud.

RAMs
----

==========================  ============  ======================
Memory                      Size          Macro
==========================  ============  ======================
sample ring                 8192 x 24     1P 8192x32
record buffer               65536 x 8     2 x 1P 8192x32
decimator history           1024 x 32     2P 1024x32
matched-filter history      32 x 66 x 32  1P 2048x64
scanner FFT work            256 x 32      1P 256x32
scanner history             1024 x 32     1P 1024x32
scanner sum, floor and hot  256 x 74      1P 256x64 pairs
context state               per unit      256 and 512-deep macros
frame-sync state            32 x 10 x 64  1P 512x64
==========================  ============  ======================

Per context the frame-sync state holds the 32-beat soft window (256 bits, 8,192 bits for 32 contexts), the held UW candidate (63 bits: valid, taken-next, c, alignment, rotation, the tau of its beat and the Q before its window), the burst settings and results (256 bits), the slip watch reference W (32 bits) and the soft Q of the beat before the window (4 bits). These fill 10 words, and a context takes 16 addresses, so the macro is 512 deep with 6 words of each context unused.
