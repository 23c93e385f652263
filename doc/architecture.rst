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
``cbd_idle_ctrl``      clock gates and RAM enables of the idle pipeline                flops
=====================  ==============================================================  =========================================

``cbd_back`` is split into ``cbd_matched_filter``, ``cbd_timing`` and ``cbd_carrier``. Shared arithmetic sits in ``cbd_cordic``, ``cbd_divider`` and ``cbd_log2``.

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

Sample n (the count) is written at address ``n mod 8192``. The write has priority in every cycle. The read port serves the scanner and the job fetch, alternating when both wait. A read of sample n is issued only when n is below the write count, and the response flags ``lapped`` when n is below the write count minus 8,192 at the time of the read.

Band scanner
------------

Frame f covers samples 128 f to 128 f + 255. The cycle in which sample 128 f + 255 is written is the tick of frame f. The scanner processes frame f after its tick when the scanner enable was set at the tick. The settings used for frame f are those in the registers at the tick (a write in the tick cycle itself is not seen).

If frame f has not started processing by the tick of frame f + 1, the scanner skips every frame up to the newest ticked one, counts one late event and restarts its learning period. A frame that starts in the cycle of the next tick is not late. This can only happen above the guaranteed scanner rate. A tick with the scanner enable clear also restarts the learning period, and a frame still pending at that tick counts as late.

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

With alpha and beta as unsigned Q4.4, neighbours taken modulo 256, and ``lo(a, b) = min(S[a], S[b])``, bin k is a peak when L is at least the learning frames setting (and at least 4) and all of these hold:

- ``16 * S[k] > alpha * F[k]`` (the alpha test);
- ``S[k] > S[k-1]`` and ``S[k] >= S[k+1]`` (largest within one bin);
- ``16 * S[k] > beta * lo(k-1, k-2)`` and ``16 * S[k] > beta * lo(k+1, k+2)`` (shoulders).

The shoulder on each side is the lower of the two neighbouring bins. A windowed carrier midway between two bins fills both of its nearest bins, and a carrier three bins away fills the bin beyond, so comparing only with the bin two away would reject 32 carriers spaced 900 Hz apart when they lie between bins. Modulated data fluctuates like noise from frame to frame and can pass these tests now and then, which the allocator's confirmation rule absorbs.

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

``make scanner-neighbour`` runs a carrier at Eb/N0 of 6 dB that starts at L = 16 beside a tone that was on from the start: 900 Hz from a bin-centred tone 10 dB and 20 dB stronger, and 1,200 Hz from a tone 20 dB stronger midway between bins, 10 trials each. The carrier's bin must be a peak in at least C = 10 frames. With the limit the fewest are 13, 13 and 15 frames, and with the plain five-bin target none.

Interpolation
~~~~~~~~~~~~~

For a peak at bin k, ``N = S[k+1] - S[k-1]`` and ``D = 2 * (2 S[k] - S[k-1] - S[k+1])``. D is positive and the magnitude of N is at most D / 2. A sequential restoring divider forms ``q = floor(|N| * 256 / D)`` in 9 bits, and the offset is ``delta = q`` or ``-q`` with the sign of N. The peak's tone is ``ks * 256 + delta`` in 1/256 bin, taken modulo 2^16, where ks is k as a signed bin (k - 256 for k of 128 or more), so 1 unit is 1.171875 Hz. Parabolic interpolation on Hann-windowed power is biased by up to 0.115 bin between bins. That is well inside the range of the data-aided estimate (0.47 bin at 2,400 baud).

Peaks leave through a FIFO in bin order 0 to 255 with the tone, ``S[k]`` and the frame index. A frame marker with the frame index goes ahead of each processed frame's peaks, also when there are none. The scanner waits when the FIFO is full, so no peak is lost.

Allocator
---------

The tone table holds 48 entries in flops, compared in parallel with every peak. An entry is free or holds a tone in one of four states:

==========  ====================================================
State       Meaning
==========  ====================================================
PENDING     new tone, waiting for confirmation
TRACKED     confirmed tone that owns a context
DROPPED     confirmed tone that found no free context
IGNORED     tone seen first while allocation was disabled, or confirmed while disabled
==========  ====================================================

When a release is applied, a TRACKED entry that names the released context becomes DROPPED and keeps its tone until it ages out, so a tone that outlives its burst still merges and is not allocated again. Each entry holds the tone and the S of its strongest sighting while pending, the frames of its first and last sighting, its sighting count n (frames in which it took at least one peak while pending, 5 bits, saturating at 31), its C, its start estimate, its rate and, when tracked, its context. Context ownership (the busy set) is separate from the table. A tracked entry can age out while its context stays busy.

Frame marker
~~~~~~~~~~~~

When the marker of frame f arrives, in this order:

1. Releases are applied, following the release rule of ``interface.rst``. A released context leaves the busy set.
2. Entries with ``f - last > 2`` are freed. A freed PENDING entry counts as expired.
3. The settings are taken from the snapshot at the tick of frame f: allocation enable, merge radius, guard, the active segment table and every per-burst setting.

Peaks
~~~~~

Each peak of frame f is handled in bin order:

1. The peak counter increments.
2. Segment lookup: the lowest enabled segment with ``low <= tone <= high``. With none, the out-of-band counter increments and the peak is dropped.
3. Merge: the lowest-numbered non-free entry with ``|tone - entry.tone| <= radius`` takes the peak. Its last sighting becomes f and the merge counter increments. While the entry is PENDING, n increments if the entry has taken no earlier peak in frame f, and a merged peak with a larger S than the entry's replaces the entry's tone and S. Otherwise the entry's tone is not changed. The first sighting can come from a few samples of carrier at the end of a frame and give a poor tone, and the strongest sighting before confirmation gives the coarse DDS word.
4. Confirmation: a PENDING entry is confirmed by the peak that brings n to C, provided ``f - first < 24``. C is set at the first sighting. An entry in a 2,400-baud segment has C = 16. An entry in a 4,800-baud segment has C = 14 when an enabled 2,400-baud segment lies within ``1024 + radius`` of its tone (``low - 1024 - radius <= tone <= high + 1024 + radius``, 1,200 Hz plus the merge radius), and C = 10 otherwise. An entry that has not reached C sightings by ``f - first = 23`` is not confirmed later. It stays PENDING and keeps taking its peaks until it ages out, when it counts as expired. On confirmation the segment lookup is repeated with the entry's tone, and that segment gives mode, rate and payload length. If allocation is disabled or the tone is now out of band, the entry becomes IGNORED and the ignored counter increments. Otherwise the detection counter increments, and the lowest free context is assigned (TRACKED, init token sent) or, with none free, the entry becomes DROPPED and the drop counter increments.
5. A peak that merges with no entry is a new tone. It takes the lowest free entry as PENDING with n = 1, or as IGNORED (and counted) when allocation is disabled. Its start estimate is ``128 (f - 3) - guard`` and its rate is its segment's. With the table full the tone-full counter increments and the peak is dropped.

Confirmation replaces any merge rule around f +- Rs/2. The alternating preamble of a burst shows lines at f +- Rs/2 for at most ``(32 sps + 640) / 128`` frames, 9 at 4,800 baud and 13 at 2,400 baud, so each C is one more than the longest line that can fall in the entry's segment. A 2,400-baud line lies 1,200 Hz from its carrier and can fall in a neighbouring 4,800-baud segment, which is why such entries near a 2,400-baud segment need 14. At 2,400 baud C is 16, which also leaves room for the RRC tails. A noise peak or a fluctuation of a data spectrum would need C sightings with no gap of more than two frames. A real carrier lasts 128 symbols (16 frames at 4,800 baud, 32 at 2,400) and shows in the moving sum for three frames more. A dropped burst's lines expire unconfirmed, so one dropped burst counts one drop. A real burst that starts near a busy context's preamble line is confirmed like any other.

C comes from the segments at the first sighting. A 4,800-baud carrier whose first, poorly placed tone falls in a 2,400-baud segment, or whose segment changes rate by a commit before its confirmation, needs 16 sightings, which a carrier hidden in some frames can miss.

We count sightings rather than wait for a sighting C frames after the first, because in a crowded band the neighbours' preamble lines can hide a 4,800-baud carrier in the last frames before its preamble. With 32 bursts starting within three frames, one carrier of the seed of ``test-top-capacity-close`` was seen in 10 frames in a row and then never again, so a rule on ``f - first`` lost it. The limit of 24 frames on ``f - first`` bounds the backlog at allocation (see the cycle budget).

``make model-capacity-close`` runs 32 bursts at 4,800 baud, 900 Hz or more apart, through the whole model and counts the runs in which every burst gets exactly one record, with no drop. The variables ``CAPACITY_SEEDS``, ``CAPACITY_SPREAD`` and ``CAPACITY_SEED`` set the number of further seeds, the frames over which the starts are spread and the seed name. ``make model-capacity-spread`` runs the same program with the starts over six frames on 201 seeds. The earlier rules were measured with the same program on the model before each change.

=================================================  =================  =================  ==================
Starts spread over, seeds                          rule on f - first  n counted by peak  n counted by frame
=================================================  =================  =================  ==================
3 frames, ``top_capacity_close`` and 20 more       20 of 21           21 of 21           21 of 21
3 frames, ``top_capacity_close`` and 200 more      199 of 201         201 of 201         201 of 201
6 frames, ``top_capacity`` and 200 more            134 of 201         192 of 201         192 of 201
=================================================  =================  =================  ==================

With starts over six frames the capacity target is missed in 9 of 201 runs, and ``model-capacity-spread`` is a known issue. In a failing run that we traced, one carrier was seen in nine frames, one short of C, before its neighbours' preamble lines hid it for good. Such a burst gets neither a record nor a drop. One of the nine failing runs lost two carriers.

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
scheduler, record unit         catch-up per context        32 x 32 bits        level
record unit, allocator, sched  release                     context             pulse
scheduler, idle control        busy and in-flight sets     32 + 32 bits        level
idle control, pipeline units   RAM enable                  1 bit               level
units, registers               counter and irq events      bits                pulses
=============================  ==========================  ==================  ===========================================

Every beat from the front and from the back carries its job's token and names its context in ``tok.ctx``. Frame sync retires a context's token no later than it passes that context's finish to the record unit, so a context is never released with a token in flight. Frame sync sends a finishing pulse to the scheduler for every finish it sends, OVERRUN included. The front fetches a job's 64 samples into a job buffer before it mixes any of them, so it knows whether the job is void when it passes the job token on. A void job's token carries ``void_job`` and no data beats. Every token (init, job, abort) is retired by frame sync once it has been handled, and the scheduler keeps at most one token per context in flight, including init and abort tokens.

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

With ``v[k] = w[4 k]`` for the 32 symbols of the window (k counted from the window start), we form ``R = sum over m = 1..16 of sum over k = 16..31 of v[k] * conj(v[k - m])``, with 64-bit accumulators for the real and imaginary parts. Every lag has 16 terms, so the mean lag is 8.5 and the angle of R grows linearly with the offset. This is the estimator of Luise and Reggiannini with M = 16, which stays within a factor of 2 of the Cramér-Rao bound at the SNRs of interest, where a one-lag estimator is 3 to 5 times worse.

R is shifted right by the smallest s that brings both parts into the range of 23-bit signed numbers, and the CORDIC gives its angle a (20 bits, turns). The DDS correction is ``rnd(a * K, 8)`` with K = 7710 at 4,800 baud and 3855 at 2,400, where a is taken as a signed 20-bit number. The range is +-282 Hz at 4,800 baud and +-141 Hz at 2,400.

CORDIC
~~~~~~

The vectoring CORDIC takes (x, y) as 24-bit signed values. If x is negative it negates both and starts the angle at 2^19, else at 0. Then for i = 0 to 15: if y >= 0, ``(x, y) = (x + (y >>> i), y - (x >>> i))`` and the angle grows by ``CORDIC_ATAN[i]``, else ``(x, y) = (x - (y >>> i), y + (x >>> i))`` and it shrinks by ``CORDIC_ATAN[i]``. Internal values are 27 bits. The angle wraps in 20 bits, and x is the magnitude times 1.6468.

Phase and amplitude estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``P = sum of v[k]`` over the 8 symbols of the phase window (19 bits). The CORDIC gives its angle b and magnitude ``A`` (the final x). The carrier loop starts with ``theta = b << 12``, minus 2^29 for QPSK and OQPSK so that s0 lands on the diagonal. The sequential divider gives the gain ``G = min(floor(3536390726 / max(A, 1)), 2^24 - 1)``, which scales the carrier amplitude to 4096. G is the soft-value gain of the burst and is set once.

Interpolation and normalization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The timing state tau is an unsigned Q16.16 count of MF samples. At the loop start tau = 4 L0, the timing integrator iota is 0, the carrier frequency nu is 0, and the step count k is 0.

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
- OQPSK: ``ec = (dq * uI(k) - mdi * uQ(k-1)) * 181 >>> 8``.

ec is saturated to 16 bits. The factor 181/256 gives all three modes a detector gain of 4096 per radian.

Loop update
~~~~~~~~~~~

With the carrier gains (Kp, Ki) of the acquisition set before UW lock and of the tracking set after, and the timing gains (Kpt, Kit):

.. code-block:: text

   nu    = sat(nu + ec * Ki, 32)
   theta = theta + nu + ((ec * Kp) << 4)                   mod 2^32
   iota  = sat(iota + ((et * Kit) >>> 12), W)
   tau   = tau + 4 * 2^16 + ((et * Kpt) >>> 8) + iota      mod 2^32

The switch to the tracking gains applies from the first step of the job after the one in which frame sync found the UW, the same job-boundary rule as the frequency correction. W is 24 in acquisition and 9 in tracking, with the same switch. That holds the timing rate to about +-970 ppm after lock. A wider integrator only let the timing run through whole symbols in long bursts, which then ended as LOST at a pilot block (``curves``).

Symbols out
~~~~~~~~~~~

Step k gives symbol L0 + k as ``(di, dq)`` for BPSK and QPSK. For BPSK frame sync uses only di for the soft values, the UW and the pilots, and dq enters only the Es/N0 estimate. For OQPSK step k (from 1 on) gives symbol L0 + k - 1 as ``(di(k-1), mdq(k))``. Symbols go to frame sync with their index and the tau the step started from. Each job ends with a job-end beat that carries the DDS word in use, including a correction found in that same job. The frequency update to the front is sent in the estimate job, before its job-end beat.

Loop gains
~~~~~~~~~~

Both loops are second-order PI loops. We size them with the loop-design equations of "New Architecture of π/3-BPSK Demodulator for Transionospheric Links" (IRJET vol. 10 no. 12, 2023), section 2.2. With damping zeta = 0.707 and ``theta = Bn T / (zeta + 1 / (4 zeta))``, the loop constants are ``Kp K = 4 zeta theta / (1 + 2 zeta theta + theta^2)`` and ``Ki K = 4 theta^2 / (1 + 2 zeta theta + theta^2)``, where K is the detector gain and Bn the one-sided noise bandwidth. The natural frequency is ``omega_n T = 2 theta``. The steady-state phase error variance of the linear loop is ``Bn T / (Es/N0)``, the figure the phase-variance run compares against.

- The carrier detector gain is 4096 per radian and one phase unit is 2^-32 turn, so the register values are ``Kp_reg = Kp * 2^32 / (2 pi 4096 16)`` and ``Ki_reg = Ki * 2^32 / (2 pi 4096)``.
- Acquisition uses ``Bn T = 0.03`` at both rates. The frequency error left by the data-aided estimate is about 7 Hz rms at 4,800 baud and Eb/N0 of 6 dB (within 2 times of the bound), and the loop pulls in 3 standard deviations, ``2 pi 22 Hz T = 0.029`` rad per symbol, below ``2 zeta omega_n T = 0.080``.
- Tracking uses ``Bn T = 0.01`` at 4,800 baud and 0.02 at 2,400, so omega_n is 90.5 rad/s at both rates and a 100 Hz/s ramp leaves a steady phase error of ``2 pi 100 / omega_n^2 = 0.077`` rad (4.4 degrees).
- The timing loop uses ``Bn T = 0.06`` with the detector gain of the alternating preamble, about 3217 per sample of timing error, so ``Kpt = Kp * 2^24 / 3217`` and ``Kit = Ki * 2^28 / 3217``. On random data the gain is about half, and so is the bandwidth. A narrower loop (0.02) stayed too long near the detector's unstable point half a symbol off and ended OQPSK bursts and some BPSK bursts as LOST (``curves-quick``), because the preamble gives it only 32 symbols.

=================  ========  ========  =================
Loop               Bn T      Kp reg    Ki reg
=================  ========  ========  =================
carrier acq.       0.03      802       513
carrier trk. 4800  0.01      274       59
carrier trk. 2400  0.02      542       231
timing             0.06      770       986
=================  ========  ========  =================

Frame sync
----------

Soft values
~~~~~~~~~~~

Each component becomes ``s = min(max(d >>> 10, -8), 7)``. The quantizer has no zero level, so s stands for s + 1/2. The nominal amplitude 4096 gives 4 (or -4) and a QPSK component gives 2 (or -3). The rotation ``rot(r)`` of a pair (I, Q) is (I, Q), (Q, -I), (-I, -Q) and (-Q, I) for r = 0 to 3. ``proj`` is I for BPSK and I + Q for QPSK and OQPSK. For BPSK the Q soft value is zero, so c(1) and c(3) are zero. The correlations rotate with a plain -s. Soft values written to the record are rotated with -s taken as -1 - s, which keeps the mid-rise meaning and the 4-bit range. Pattern bit b maps to ``u = 1 - 2 b``, with the first symbol sent being bit 31 of ``UW`` and bit 15 of ``PILOT``.

UW search
~~~~~~~~~

For every symbol of index below the search limit, once 32 symbols have been seen, ``c(r) = sum over i of u(i) * proj(rot(r, s(i)))`` over the last 32 soft pairs, i = 0 being the oldest. The best r is the lowest r with the largest c. The UW is found when ``c(best) >= T``, where T is the UW threshold for BPSK and ``thr + (thr >> 1)`` for QPSK and OQPSK. The rotation R = best is fixed. Frame sync sends the lock pulse to the back before it retires the job that found the UW.

OQPSK has one more ambiguity. The timing and carrier loops can settle half a symbol late or early with the phase turned by 90 degrees. The decisions are then paired across symbols, and a half-symbol shift of OQPSK reflects the constellation, which no rotation undoes. For OQPSK, with symbol beat n carrying the soft pair (a(n), b(n)), the search therefore runs over two alignments: alignment 0 pairs (a(n), b(n)) and alignment 1 pairs (b(n-1), -a(n)), with -a taken as ``-1 - a`` on soft values so that it stays within -8 to 7 and keeps the mid-rise meaning. c is taken for both alignments and all four rotations. The best is the largest c, and on a tie the lower alignment and then the lower r. The alignment found at lock is used for every later pair (data and pilots) and for the Es/N0 values, which are paired the same way from the derotated values with a plain negation. In alignment 1 the first beat of a context has no b(n-1), which is taken as zero. A symbol with index at or above the limit, before lock, ends the burst as NO_UW with no symbols.

At lock the timestamp is formed from ``tau_uw = tau(k) - 124 * 2^16``, where tau(k) is the tau carried by the symbol beat that completed the UW. For OQPSK the offset is 128 * 2^16 in alignment 0 and 130 * 2^16 in alignment 1. Then: ``ts = 256 S0 + (tau_uw >> 6) - 19584`` at 4,800 baud and ``256 S0 + (tau_uw >> 5) - 34944`` at 2,400, in 1/256 sample. The record holds ``ts >> 8`` and ``ts[7:0]``.

Es/N0
~~~~~

With the derotated values d of the 32 UW symbols rotated by R, ``p(i) = u(i) * di`` for BPSK and ``(u(i) * (di + dq) * 181) >>> 8`` otherwise, ``Sa = sum p(i)`` and ``E = sum (di^2 + dq^2)``. With ``Num = Sa^2`` and ``Den = 32 E - Sa^2`` (1 if not positive), ``L(x) = 256 e + LOG2_FRAC[m]``, where e is the position of the leading one of x and m the 8 bits below it (zero-filled), and ``L(0) = 0``. The field is ``sat(rnd((L(Num) - L(Den)) * 771, 12), 16)`` in 1/16 dB. It is zero when ``enable_esn0`` is off.

Payload and pilots
~~~~~~~~~~~~~~~~~~

After the UW every symbol is a data symbol, except that after every 256 data symbols (when more are due) the next 16 are a pilot block. Data symbols are written to the record rotated by R, one soft value for BPSK and two for QPSK and OQPSK.

At the end of a pilot block ``c(r)`` is taken over its 16 soft pairs (already rotated by R) with the pilot pattern. Both pilot thresholds are scaled for QPSK and OQPSK as T is (``thr + (thr >> 1)``). If the largest c is below the loss threshold, the burst ends as LOST with the data symbols so far. Otherwise, if the best r is not 0 and its c reaches the pilot threshold, R becomes ``(R + r) mod 4`` and the slip counter increments. The burst ends as OK when the payload length is reached.

Record unit
-----------

Each context owns a 2,048-entry region of the record SRAM, one byte per symbol (I in the low nibble). Frame sync writes symbols as they are decided. A finish (OK, LOST, NO_UW from frame sync, OVERRUN from an abort or a void job) goes into a queue. The first finish of a context wins and later ones are dropped until its next init. Records are sent one at a time from the queue, header then soft values, and the context is released after the last word is accepted.

Idle control
------------

When no context is busy and no record is pending, the clocks of the scheduler, front, back, frame sync and record unit are gated and their RAM enables are held low. Only the ring and the scanner run, and the scanner is gated between frames. An init token wakes the pipeline.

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

The frequency estimate adds 16 complex MACs per symbol for window symbols 16 to 31 only. Those jobs take up to 709 cycles at 4,800 baud (three per burst) and 669 at 2,400. The scanner takes about 4,200 cycles for the FFT and about 1,300 for the bin pass per frame, against 8,192 cycles per frame at the guaranteed scanner rate.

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
==========================  ============  ======================
