Design review
=============

The plan of the block was reviewed before design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported faults they could show (R1 to R10). A second reading of the plan against the requirements found four more (R11 to R14). Every case was fixed in the specification before or during unit design. Building and checking the units then showed further faults in the specification itself (D1 to D19), which were fixed the same way unless the table says otherwise. Later changes of the loops, frame sync, detection rules, peak tests, the allocator's screen, clock gating and the UW search were reviewed in the same way before their RTL, each by one reviewer with only the requirements and the changed specification. Each row names the test or run that shows the case, and whether it is in the repository now.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - R1
     - With all 32 contexts busy, a 33rd burst shows its carrier for about 20 frames and its preamble lines for about 7 more. Every sighting is a new detection, so one burst counts about 35 drops. If a context frees in mid-carrier, the burst is allocated with a start estimate after its true start and ends as NO_UW. Re-enabling allocation mid-carrier does the same.
     - high
     - Tones live in a 48-entry table. A dropped tone stays in its entry as DROPPED while it is seen, and a tone seen while allocation is disabled stays IGNORED, so neither is allocated later. Since detections need confirmation, a dropped burst's preamble lines expire unconfirmed.
     - ``test-allocator`` (33rd tone, enable mid-carrier), ``model-test``, ``test-top-drop``
     - yes
   * - R2
     - A strong burst is seen early, so its start estimate is about 50 symbols before its true start. Its preamble lines at f +- Rs/2 then appear after a merge window placed at the nominal preamble offset and take two extra contexts.
     - high
     - The line merge window is gone. A new tone is confirmed only on its C-th sighting, counted once a frame within 24 frames of the first (C of 10 at 4,800 baud, 14 near a 2,400-baud segment, 16 at 2,400), more than any preamble line can give.
     - ``test-allocator`` (lines never confirm), ``model-test`` (bursts at 6 and 20 dB give one detection each)
     - yes
   * - R3
     - At 5 cycles per sample with two backlogged contexts, a job issued just before the abort point waits behind another context's job, and every sample it fetches has been overwritten. Symbols built from them reach the record. A finished context held by output back-pressure for over 106 ms also raises a false overrun.
     - high
     - The front fetches a whole job before mixing and checks each sample against the write count minus 8,192. A lapped sample voids the job and the burst ends with OVERRUN after the previous job. Finishing contexts are not checked.
     - ``test-scheduler`` (lapped fetch at an accelerated rate), ``test-front`` (void job), ``test-top-stall-ring`` (output held for about three ring lengths while every context waits)
     - yes
   * - R4
     - BPSK at 4,800 baud and 6 dB: a one-lag frequency estimate over the carrier is about 27 Hz rms, while a loop sized for the ramp pulls in about 25 Hz, so many bursts slip during the UW and end as NO_UW.
     - high
     - Luise and Reggiannini estimate with 16 lags over 32 symbols, within 2 times of the bound, and an acquisition loop bandwidth that pulls in 3 standard deviations of its error, switched to tracking at UW lock.
     - ``curves-quick`` and ``curves`` (frequency error against the bound, UW lock at 6 dB)
     - yes
   * - R5
     - With the derotator after the Farrow and TED, the midpoint sample kept the burst's random phase, the TED gain went as its cosine and the timing loop hung at T/2 for half of all bursts. For OQPSK the Q pick leaked the I transition at 45 degrees.
     - high
     - Both interpolants are derotated before the decisions, the TED and the Q pick, and the midpoint gets the half-symbol phase advance.
     - ``test-back-model`` (phase 0 to 360 degrees, OQPSK at 45 degrees), ``curves``
     - yes
   * - R6
     - 32 equal carriers 900 Hz apart. A CFAR term from reference bins sees the neighbouring main lobes and detects no interior carrier.
     - high
     - Threshold against the bin's own floor only, with a shape test against the shoulders.
     - ``test-scanner-model`` (32 carriers), ``model-test``
     - yes
   * - R7
     - A CW interferer inside a segment is never learned by a floor that stays frozen near every peak, and it is detected again every 55 ms, each time holding a context until NO_UW.
     - medium
     - A floor stays frozen for at most ``SCAN_FREEZE`` frames (48, the longest tone of a real burst), then adapts.
     - ``test-scanner-model`` (steady CW stops being reported), ``test-scanner-freeze``
     - yes
   * - R8
     - UW and pilot patterns, thresholds and the search limit were read live, so a write cut in-flight bursts. A detection between the words of a segment write got a mix of old and new.
     - medium
     - Every per-burst setting is copied into the context at allocation. Segment writes go to a shadow table and take effect on a commit. All settings of a frame are sampled at its tick.
     - ``test-regs``, ``test-allocator`` (commit between detections), ``test-top-writes``
     - yes
   * - R9
     - A pilot pattern of sixteen equal symbols makes each pilot block a pure tone, detected again as a new burst, seven times in a 2,048-symbol burst.
     - medium
     - The pilot register rejects patterns that are not balanced (eight ones, no run over three, no alternation over four). Payloads are assumed scrambled.
     - ``test-regs`` (PSLVERR), ``test-top-long-burst``
     - yes
   * - R10
     - A 65-tap filter at 8 samples per symbol at 2,400 baud cost 130 M MAC/s, over the budget, and a recount of the back stage gave 1,150 to 1,250 cycles per job.
     - medium
     - The 2,400-baud matched filter computes every second output, so the loops run at 4 samples per symbol for both rates. The back stage measures 650 and 616 cycles per loop job.
     - ``test-back-4800``, ``test-back-2400`` (cycles per job), ``test-top-capacity``. Synthesis and timing were not run.
     - in part
   * - R11
     - A burst B starting 1,400 samples after burst A, 2,400 Hz above it and 10 dB stronger, lies on A's preamble line while A's line window is open. The line merge rule swallows every sighting of B, so B gets no context, or one too late, and is not even counted as a drop.
     - high
     - No line merge rule. B is a new tone and is confirmed after C frames with the start estimate of its first sighting, which the ring still holds.
     - ``test-allocator`` (a burst on a busy context's line)
     - yes
   * - R12
     - 32 equal carriers 3 bins apart lying midway between bins. Each carrier fills two bins equally, and the bin two away holds the same power from the next carrier, so both candidate bins fail a shoulder test against the bin two away, and 30 carriers get neither a record nor a drop.
     - high
     - A peak must be the largest within one bin only, and each shoulder is the lower of the two bins on that side.
     - ``test-scanner-model`` (carriers on and between bins), ``model-test``
     - yes
   * - R13
     - A dropped burst's alternating preamble shows lines at f +- Rs/2 that no rule covers, so one dropped burst counts three drops, or takes two freed contexts that end as NO_UW.
     - high
     - Lines last fewer frames than the confirmation needs, so they expire as pending tones and are neither detections nor drops.
     - ``test-allocator``, ``test-top-drop``
     - yes
   * - R14
     - A strong burst's payload fills about 20 bins whose four-frame sums fluctuate like noise. A bin passes both shoulder tests now and then, giving a false peak every five to ten frames that takes a context until NO_UW.
     - medium
     - Confirmation: a tone must be sighted in C frames within 24 frames of its first sighting.
     - ``model-test`` (a strong modulated burst gives one detection), ``test-scanner-model`` (burst case)
     - yes

Faults found during design
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - D1
     - With both parts alternating half a symbol apart, the OQPSK preamble is a single tone at Rs/2. Timing and carrier phase slide together, the loops settle up to half a symbol off and re-lock during the UW, and the UW correlation falls below the threshold.
     - high
     - Only I alternates in the OQPSK preamble.
     - ``test-back-4800``, ``model-decode-oqpsk-timing``
     - yes
   * - D2
     - OQPSK loops that settle half a symbol off give decisions paired across symbols, and the pairing reflects the constellation, which no rotation undoes.
     - high
     - The UW search tries a second alignment, pairing the Q of one beat with the negated I of the next.
     - ``test-frame-sync``, ``test-back-oqpsk-half``, ``model-decode-oqpsk-half-symbol``
     - yes
   * - D3
     - Summing every available product per lag weights short lags more, so the frequency estimate came out at 0.89 of the true offset.
     - medium
     - Every lag sums exactly 16 products.
     - ``test-back-freq-truth``, ``curves``
     - yes
   * - D4
     - The loop constants used omega_n T where the design equations take Bn T / (zeta + 1/(4 zeta)), so every loop ran at twice its stated bandwidth.
     - medium
     - Constants recomputed, and the variance figure corrected to Bn T / (Es/N0).
     - ``curves`` (phase variance against the linear loop)
     - yes
   * - D5
     - A timing loop of Bn T 0.02 stayed near the detector's unstable point when the timing started about half a symbol off, and such bursts ended as LOST.
     - medium
     - Timing loop widened to Bn T 0.06. BPSK at 2,400 baud still loses about one burst in 120 near the BER point (known issue).
     - ``curves-quick``
     - yes
   * - D6
     - The first sighting of a tone can come from a few carrier samples at the end of a frame and give a coarse word 1.5 bins off, beyond the data-aided estimator's range.
     - medium
     - While pending, the strongest sighting replaces the entry's tone.
     - ``model-test-coarse``, ``test-allocator``
     - yes
   * - D7
     - A quantizer with a zero level cost about 1 dB for QPSK.
     - medium
     - Mid-rise 4-bit soft values, -8 to +7.
     - ``curves``
     - yes
   * - D8
     - The register unit latches a frame's settings at the tick, and the scanner latched its inputs at the same tick, so the scanner worked with the previous frame's settings.
     - medium
     - The scanner's tick and count are delayed by one cycle at the top level.
     - ``test-scanner-model`` (settings case), ``test-top-writes``
     - yes
   * - D9
     - Frame sync sent a burst's finish a few cycles before it retired the burst's last token, so a short record could release the context with a token still in flight.
     - medium
     - The token is retired no later than the finish is passed on.
     - ``test-frame-sync`` (assertion), ``test-scheduler``
     - yes
   * - D10
     - For BPSK the symbols carried no Q, so the Es/N0 estimate missed half of the noise and read about 2 dB high.
     - low
     - BPSK symbols carry Q, used only by the Es/N0 estimate.
     - ``test-back-model``, ``curves-quick`` (Es/N0 field error)
     - yes

   * - D11
     - In bursts of 2,048 symbols the timing integrator could wander to thousands of ppm and let the timing run through whole symbols, so a pilot block was read one symbol off and the burst ended as LOST, several bursts in a hundred at 2,400 baud.
     - medium
     - First fixed by holding the integrator to 9 bits after lock. The cause was later found to be wind-up during acquisition (D15), and the clamp is gone.
     - ``curves``
     - yes
   * - D12
     - 32 bursts 903 Hz apart starting within six frames: the last burst's carrier was hidden by its neighbours' preamble lines before it had been seen for 11 frames, so it was never confirmed.
     - medium
     - C at 4,800 baud is 10 sightings, one more than the longest preamble line, counted within 24 frames of the first sighting, so a carrier hidden for a frame or two is still confirmed. With starts spread over six frames a carrier is still lost now and then (V2).
     - ``test-top-capacity``, ``test-top-capacity-close``
     - yes

   * - D13
     - BPSK at 6 dB: the UW threshold scales with the gain from an 8-symbol amplitude estimate, and a high estimate let a sidelobe of the UW against the preamble reach the threshold one or up to 54 symbols early. The burst ended as LOST at its first pilot block, or as OK with a wrong payload when it had no pilot block.
     - high
     - Lock also needs ``16 c >= 10 M``, where M is the magnitude of the same 32 soft pairs, so the test does not depend on the gain.
     - ``curves`` (UW lock at the right place), ``test-frame-sync``
     - yes
   * - D14
     - OQPSK bursts whose loops slid half a symbol after lock passed every pilot check at about half the nominal correlation, above the loss threshold, and left as OK records with 25 to 50% of their bits wrong.
     - high
     - Each pilot block is also correlated one beat early, one beat late and in the other OQPSK alignment. A block found off grid ends the burst as LOST.
     - ``curves`` (OK records with corrupted payloads), ``model-decode`` (UW one beat early), ``test-frame-sync``
     - yes
   * - D15
     - The loops start on carrier symbols, so the timing meets the preamble with up to half a symbol of error. Pulling that in charged the timing integrator, which had not decayed by the end of the UW, so the timing slid by a symbol during the UW or ran through whole symbols later.
     - high
     - The integrator is held at zero until UW lock (first-order acquisition), and tracking uses Kpt/4 and Kit/16.
     - ``curves``, ``model-decode`` (clock offsets of +-100 ppm), ``test-back-*``
     - yes
   * - D16
     - The OQPSK phase detector multiplied each rail taken at the other rail's instant, where that rail is in transition, and the self-noise put the phase variance at 1.53 times the linear loop at 2,400 baud.
     - medium
     - The expected transition value, from the two decisions either side, is taken off before each product. Taking each rail only at its own instant was tried and doubled the variance, because the remaining gain is 0.63 of full.
     - ``curves`` (phase variance), ``test-back-model``
     - yes
   * - D17
     - Synthesis of the whole block at 64 MHz: the scheduler's 32 lag compares with the round-robin grant and the 64-bit start add, the loops' chains into tau and theta, the Es/N0 products and the front lane's last tap sum failed setup by up to 4 ns.
     - high
     - Registered lag compares that stay exact to the cycle, a one-cycle issue stage, the job start formed from kept low bits, and pipeline stages in the loops, the Es/N0 engine, the front lane and the matched filter, each bit-exact with the model.
     - ``make synth``, ``test-scheduler``, ``formal-scheduler``, ``test-back-*``, ``test-top-*``. Some paths still fail in the netlist as written (known issues).
     - in part
   * - D18
     - Frame sync retired the token that ended a burst as its store ended, and sent the finishing pulse one cycle after the record unit took the finish, or later while the record queue refused it. In between the scheduler saw the context busy, with nothing in flight and not finishing, and a context with its next job written got one more job. In ``test-top-tone-full-alloc`` context 31 retired its last job and passed its NO_UW finish at cycle 3,266,537, was granted a job at 3,266,538 as its finishing pulse arrived, and was released at 3,266,551 with that job in the issue stage and a job of context 28, released earlier in the same way, still offered to the front. Context 31 was the last busy context, so the scheduler's domain closed with a token offered, which the front took again on every cycle. The specification allowed this order, because it bound only the retire to the finish.
     - high
     - The finishing pulse goes with the retire that ends the burst. The specification says so, frame sync checks it (``finishing_with_retire_a``), and ``cbd_top`` checks that no context is released with a token in flight (``release_none_in_flight_a``).
     - ``test-top-tone-full-alloc``, ``test-scheduler`` (a backlogged burst whose finishing pulse comes with its last retire)
     - yes
   * - D19
     - 32 bursts at 4,800 baud 900 Hz apart from -13,842.4 Hz in four segments (BPSK, QPSK, OQPSK, BPSK) at 15 dB, starting within two frames: the BPSK carrier at 7,757.6 Hz, three bins above an OQPSK carrier of twice its power, failed its lower shoulder test in many frames, was a peak in 6 frames and then 4 more in a new entry, and got neither a record nor a drop. The OQPSK carrier's skirt filled the far shoulder bin as much as the carrier's own leakage filled the near one.
     - high
     - The far shoulder bin is reduced by 3/16 of the bin beyond it when that bin is a local maximum stronger than the candidate (``architecture.rst``, Peak tests), reviewed as H1 to H4 below. Freeing pending tones later and a smaller beta were tried first and broke other runs.
     - ``model-capacity-two-frames``, ``test-top-capacity-two-frames``, ``test-top-shoulder-neighbour``, ``scanner-neighbour``
     - yes

Review of the loop changes
--------------------------

The changes D15 and D16 were reviewed before their RTL by a reviewer who had only the requirements and the changed specification.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - L1
     - The timing loop's bandwidth and damping were quoted at the BPSK preamble gain, which the tracking loop never sees. On data the loops run at Bn T 0.0097 (BPSK) and 0.0116 (QPSK, OQPSK), so a check written from the quoted figures would fail in every mode.
     - medium
     - The detector gain is given per mode on the preamble and on data, with the bandwidth and damping each mode runs at. A tracking integrator of Kit/32 was tried and showed no gain, so Kit/16 stays.
     - ``curves``
     - yes
   * - L2
     - BPSK at +100 ppm and high SNR: rounding the integrator step down leaves a dead zone below an error of 66, the tracking lag sits inside it and the integrator never charges, and with noise the rounding biases the timing.
     - low
     - The step is rounded, ``rnd(et * Kit, 16)``.
     - ``test-back-*``, ``test-back-model``, ``test-top-*``. The clock-offset bursts of ``model-decode`` pass with both rules, so no run shows the dead zone.
     - in part
   * - L3
     - The stated tracking constants (theta 0.0142, zeta 0.66, Bn T 0.015) did not follow from the cited equations.
     - low
     - Recomputed as 0.0137, 0.686 and 0.0144.
     - none, text only
     - n/a
   * - L4
     - The symbol clock tolerance was justified by the carrier Doppler, which has no bearing on it.
     - low
     - The tolerance is stated as +-100 ppm, with the lag it gives in each loop.
     - ``model-decode`` (+-100 ppm bursts)
     - yes
   * - L5
     - The names theta and c each stood for two things.
     - low
     - Renamed to ``theta_d`` and ``c_trans``.
     - none, text only
     - n/a

Review of the frame-sync changes
--------------------------------

The changes D13 and D14 were reviewed before their RTL in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - F1
     - BPSK, 512 data symbols, a 180 degree carrier slip after pilot symbol 3: c0 is 40 at r = 2, between the loss and the pilot threshold, so the block passed and the second half of the payload left inverted in an OK record.
     - high
     - Any block whose best rotation is not 0 ends the burst as LOST, and the pilot threshold is used only for blocks found off grid. The interface states what the check cannot see.
     - ``model-decode`` (step inside a pilot block), ``test-frame-sync`` (QPSK block between the thresholds)
     - yes
   * - F2
     - BPSK, 257 data symbols, a failing block: the check runs on data symbol 256, and the record could hold 256 or 257 symbols, or be OK.
     - medium
     - The check comes first on the trigger beat. A failed check gives LOST with 256 b data symbols, and after a pass the trigger symbol counts as data.
     - ``test-frame-sync`` (payload of 257, lost and passed)
     - yes
   * - F3
     - The beat after a pilot block can be a job-end beat, which carries no symbol.
     - low
     - The check waits for the next symbol beat. A void job or an abort first ends the burst as OVERRUN with the block unchecked.
     - ``test-frame-sync`` (void job before the check)
     - yes
   * - F4
     - The window magnitude M of OQPSK alignment 1 was defined in two ways that differ by up to 7.
     - low
     - One definition over the 32 beats of the window as they arrive.
     - ``test-frame-sync``
     - yes
   * - F5
     - ``CNT_SLIP`` counted at the check, so a clear between the check and the record gave a LOST record with no slip counted.
     - low
     - ``CNT_SLIP`` counts with the record.
     - ``test-top-*`` compare every counter with the model, but no top-level test has a slip.
     - in part

Review of the detection changes
-------------------------------

Two detection rules were changed before their RTL: the scanner floor is learned from a five-bin sum until the peak tests start, so that a floor loaded from one noisy sum no longer starts low, and a pending tone is confirmed by its C-th sighting within 24 frames of the first, so that a carrier hidden for a frame by its neighbours' preamble lines is still allocated. The changes were reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - V1
     - A 2,400-baud burst 2 to 3 bins above a 4,800-baud segment: its lower preamble line lies in the 4,800-baud segment, is sighted in 10 frames in a row and is confirmed with C = 10, so one burst takes two contexts, or counts two drops when all are busy.
     - high
     - C is 14 for a 4,800-baud tone within 1,024 plus the merge radius of an enabled 2,400-baud segment.
     - ``model-line-segment``, ``test-allocator``
     - yes
   * - V2
     - 32 bursts at 4,800 baud starting over six frames: in 9 of 201 model runs a carrier was seen in 9 frames and then hidden for good, so it got neither a record nor a drop. Nine of the ten lost carriers were BPSK carriers beside a QPSK or OQPSK carrier of twice their power, as in D19.
     - high
     - The far shoulder of D19. A carrier that a neighbour's preamble line hides after nine sightings is still lost, which the README lists.
     - ``model-capacity-spread``
     - yes
   * - V3
     - A strong tone present while the floor is learned: the five-bin target raises the floor up to 3.5 bins away, and a burst starting 900 Hz away after learning is never detected.
     - medium
     - During learning the target is the five-bin sum held to at most twice the bin's own sum.
     - ``scanner-neighbour``, ``scanner-noise``, ``test-scanner-model``
     - yes
   * - V4
     - Two peaks of one frame that both merge into one entry counted as two sightings by one reading of the rule and one by the other, so the model and the RTL could disagree on the frame of confirmation.
     - medium
     - An entry counts at most one sighting a frame.
     - ``test-allocator`` (two peaks in a frame)
     - yes
   * - V5
     - The outcome stated for bursts 300 Hz and 600 Hz apart held only for carriers on bin centres and used "usually", so a verifier could not check it.
     - medium
     - The outcomes are restated in ``interface.rst`` as checkable rules, with the losses stated as a limitation.
     - ``model-adjacent``, ``test-top-adjacent-bins``
     - yes
   * - V6
     - The backlog figures at allocation were 256 samples short, and a large lookback guard breaks the 40 ms target.
     - low
     - Figures corrected (3,840 samples at the 24-frame limit, cleared in 35.2 ms), and the guard for which the target holds is stated (778 samples).
     - cycle budget in ``architecture.rst``
     - yes

Review of the split clock gating
--------------------------------

The split of the clock gating into unit domains and register banks (``architecture.rst``, Idle control) was reviewed before its RTL. Every finding below is fixed in the specification, and the RTL is built to it.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - G1
     - ``token_q`` gated by its write with no hold multiplexer: in a run with the gates forced open it loads a new value while its valid waits, so the forced-open runs could never match the model.
     - high
     - Every bank keeps ``if (write) q <= d`` and its gate takes an enable that covers the write.
     - ``test-top-capacity-open``, ``test-top-noise-open``, ``test-top-banks-open-*``, bank hold assertions (``CBD_GATES_OPEN``)
     - yes
   * - G2
     - A drop confirmed by the last peak of a frame sets the allocator's registered event as the allocator goes idle. No enable covered the event, so ``CNT_DROP`` counted in every cycle until the next frame.
     - high
     - Every counter and interrupt event is listed with its kind, every event register is in its unit's enable, and the scanner and allocator get active terms.
     - ``alloc_quiet_a``, ``alloc_events_clocked_a``, counters in ``test-top-*`` (``test-top-drop`` counts one drop)
     - yes
   * - G3
     - A registered front enable holds back the edge on which the scheduler sees its job taken, so the job is lost and the context hangs.
     - medium
     - A domain with a registered enable ANDs it into every ready it drives.
     - none, because no domain enable is registered and no gate enable pin fails in ``synth``
     - n/a
   * - G4
     - Gate enables followed ``m_axis_tready_i``, ``s_axis_tvalid_i`` and the APB inputs in the same cycle with no stated delay budget.
     - medium
     - Every such enable is replaced by a flop-only term, and the input delays are taken from the constraints.
     - ``test-top-wake``, ``release_clocked_a``, ``tick_clocked_a``, ``late_write_covered_a``, ``test-regs``, gate enable pins not among the failing endpoints of ``synth``
     - yes
   * - G5
     - ``STATUS[0]`` lost its definition with the single gate.
     - low
     - Defined in ``interface.rst`` by the contexts between allocation and release.
     - ``test-regs``, ``test-top-*``
     - yes
   * - G6
     - A reset edge inside a gate latch's window can give a runt clock pulse while RAM controls fall.
     - low
     - The reset text says what such a pulse can do to RAM words and unreset flops.
     - none (not visible in zero-delay simulation)
     - n/a
   * - G7
     - Two channel checks had the same name, and the matched-filter history, the two-port RAM's read port and the test enable were not named exactly.
     - low
     - Named channel table, RAM port rules and a tied test-enable net.
     - channel assertions in ``cbd_top``, ``gate_test_en``, ``test-sram-macros``
     - yes
   * - G8
     - A counter read in the cycle of its event had no stated outcome.
     - low
     - The read returns the value from before the event.
     - ``test-regs``
     - no

Review of the UW search change
------------------------------

A preamble tail test (``8 P >= c`` over the 16 beats before the UW window, BPSK and QPSK) and a one-beat hold of a UW candidate were added to the UW search so that a lock one symbol off, on a carrier sidelobe, with the timing half a symbol off, or in the wrong OQPSK pairing ends as NO_UW instead of an OK record with a wrong payload when no pilot block follows. The change was reviewed before its RTL in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - U1
     - OQPSK with the timing half a symbol off: the partial alignment-0 candidate falls on the last symbol of a job, and "the next beat" could be read as the job-end beat, so the full UW of alignment 1 one symbol later was never compared and the record left OK with a quarter of its bits wrong.
     - high
     - The held candidate waits for the next symbol beat of the same context. Job ends, tokens and other contexts' beats neither take nor replace it, and a void job or abort while a candidate is held ends the burst as OVERRUN without lock.
     - ``test-frame-sync`` (void job while held, OQPSK replacements across a job), ``take_only_held_a``, ``held_before_lock_a``
     - yes
   * - U2
     - Es/N0 was taken from the held window, but at the taking beat a history sized for the old rule had already dropped UW symbol 0 (clean BPSK, Sa of 8A instead of 32A).
     - high
     - The taking beat is not written to the Es/N0 ring, the Q replaced by the held beat's write is kept with the candidate for alignment 1, and the finish waits for the estimate.
     - ``test-frame-sync`` (known Es/N0 in BPSK, OQPSK alignment 1 and a payload of 1), ``no_ring_write_at_take_a``, Es/N0 field in every ``test-top-*``
     - yes
   * - U3
     - At or above the search limit a chain of replacements was bounded only by c, so a UW completing past the limit was found or not depending on an earlier candidate.
     - medium
     - At or above the limit a held candidate can be replaced once, and the replacement is taken on the next symbol beat.
     - ``test-frame-sync`` (UW at the limit, one replacement at the limit), ``final_taken_a``, ``search_ends_a``
     - yes
   * - U4
     - The 48-beat window and the held candidate had no place in the RAM table, and frame sync had no per-beat cycle figure.
     - low
     - Frame-sync state of 11 words of 64 bits per context in a 512 x 64 macro, and the cycles per beat in the budget.
     - ``test-frame-sync`` cycle figures, ``synth``
     - yes
   * - U5
     - The widths of c, P, 16 c and 10 M were not stated.
     - low
     - Widths given in the specification.
     - ``held_corr_range_a``, ``tail_range_a``, ``test-frame-sync`` (full-scale QPSK)
     - yes

Review of the slip watch
------------------------

The slip watch ends a locked burst as LOST when its timing moves more than 1.25 MF samples from its value at lock or at the last passed pilot check, so that a timing slide after lock no longer leaves an OK record with a wrong payload where no pilot block follows. The change was reviewed before its RTL in the same way, from the requirements and the changed specification only.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - W1
     - The text said the bound lies between the timing wander of right bursts and a slide, but a right OQPSK record of the BER runs reached 170,757 tau units, above the bound and above the 131,072 of a half-symbol slide.
     - medium
     - The claim was removed. The bound rests on the measured distribution, and a right OQPSK burst still pulling in at lock can pass it. The right bursts it ends are in the known issues.
     - ``curves``, ``curves-short``
     - yes
   * - W2
     - The measured wander of right bursts (53,310 to 84,654) is 6 to 10 times what the clock offset and the tracking lag give, and the text did not account for it.
     - medium
     - The text names the tracking-loop jitter at low Eb/N0 and the pull-in at lock as its sources and says that the bound is set from measurement, with no closed-form figure.
     - ``curves-short`` (trial model that kept the largest ``|e|``)
     - yes
   * - W3
     - The BER losses were said to be unchanged without an OQPSK figure, and a watch that cut the record back to the last check raised the OQPSK BER.
     - medium
     - A burst ended by the watch keeps the data symbols written before the failing beat, as after a failed pilot block. ``curves`` was run again with the watch.
     - ``curves``
     - yes
   * - W4
     - Beats of the same job after the burst's own finish were not excluded from the watch, so a second LOST could follow an OK.
     - low
     - A finished burst is never tested again, because frame sync drops the later beats of a finished context until its next init.
     - ``test-frame-sync``, ``model-decode``
     - yes
   * - W5
     - With the watch ahead of the pilot check, a burst that slides within a pilot block ends with slip field 0, and ``CNT_SLIP`` misses a turned block in it.
     - low
     - The order was kept, and ``interface.rst`` states the effect on the slip field and ``CNT_SLIP``.
     - ``test-frame-sync``
     - yes
   * - W6
     - The cycle figures of frame sync predated the twelfth state word and the watch stage.
     - low
     - The figures were measured again with the watch.
     - ``test-frame-sync``
     - yes

Review of the scanner's engine clock split
------------------------------------------

The FFT and the bin pass of the scanner got clock gates of their own inside the engine domain, to bring down the empty-band power. This change was reviewed after its RTL had landed, from the requirements and the changed specification only. S1 to S4 are now closed in the specification ("Scanner engine" and "Assertions" under "Idle control" in ``architecture.rst``), and each has checks in the RTL that the scanner unit tests and the top-level noise runs pass. S5 stays in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - S1
     - The text names only the reader of ``bins_product_q``. A register of the shared multiplier on the ``fft`` or ``bins`` clock that the other phase also needs would freeze, and every bin or every FFT product of a frame would be wrong.
     - medium
     - The text lists every register around the shared multiplier with its clock, its writes and its readers. Each is written and read by one half only and takes that half's clock. The FFT takes the combinational product of its own operands and never reads ``bins_product_q``, which the bin pass reads only in phases 2 and 3 of a slot. ``fft_product_a`` and ``bins_product_a`` in ``cbd_scanner`` check both rules.
     - ``test-scanner-*``, ``test-scanner-model``, ``test-top-noise``, ``test-top-capacity`` and their ``-open`` runs
     - yes
   * - S2
     - No check catches an ``fft`` or ``bins`` output left high behind a closed gate, for example a peak push that would repeat on every edge of the ``scan`` domain. The quiet and clocked-channel checks name only the ``engine`` enable.
     - medium
     - ``fft_quiet_a`` and ``bins_quiet_a`` in ``cbd_scanner``, sampled on ``clk_i`` with ``engine_q`` as the active terms. A closed half must be idle, with no ring read in flight and no division running, must drive no ring request, RAM enable, push or done, and ``engine_q`` must not enter its phase at the next edge. ``fft_done_clocked_a``, ``push_clocked_a``, ``bins_done_clocked_a`` and ``fft_ram_in_domain_a`` check the channels inside the scanner. In ``cbd_top``, ``scan_read_clocked_a`` now takes the ``fft`` enable and ``scan_events_clocked_a`` the ``bins`` enable for the frame event.
     - ``test-scanner-*``, ``test-scanner-model``, ``test-top-noise``, ``test-top-capacity`` and their ``-open`` runs
     - yes
   * - S3
     - The text does not say where the learning restart and the history slot are kept, so a write by frame control to a bin-pass register at ``start`` or at a tick would be lost with the ``bins`` gate closed.
     - medium
     - The text states that the bin pass takes its frame, L, history slot and settings only from the engine's frame registers, written at ``start``. The learning restart is ``learn_q`` of frame control and reaches the bin pass as L = 0, and the history slot is ``slot_q``. The RTL matches, and frame control writes no register of the FFT or the bin pass, so no write can be lost behind their gates. ``frame_held_a`` checks that the frame registers hold from the edge after ``start`` to the end of the bin pass.
     - ``test-scanner-late``, ``test-scanner-late-edge``, the other ``test-scanner-*``, ``test-top-noise``
     - yes
   * - S4
     - ``fft_done`` was not defined. A registered done pulse would stay high behind the closed ``fft`` gate and run the bin pass twice.
     - low
     - The text defines ``fft_done`` as the decode of the ``FftDone`` state, one cycle long and the last with ``engine_q == EngineFft``, and the bin pass's done as the decode of ``BinsDone``. The RTL matches. A done left high behind a closed gate fails the quiet check of its half and its channel check (``fft_done_clocked_a`` or ``bins_done_clocked_a``).
     - ``test-scanner-*``, ``test-top-noise``
     - yes
   * - S5
     - The empty band stays at 23.8% of the load, and gating the bin-pass registers to one edge in four saves only about 0.7 mW of the 0.81 mW needed.
     - high
     - In the known issues. The FFT registers by phase, the bin pass's replay store and the ring's free-running flops are the next candidates.
     - ``power``
     - yes

Review of the timing acquisition
--------------------------------

The timing is set once from alternating-sign sums over the preamble, before the UW can be searched, instead of being pulled in by the zero-crossing loop from up to half a symbol off (``architecture.rst``, Timing acquisition). The change was reviewed before its RTL by one reviewer with only the requirements and the changed specification, who worked the cases below with a floating-point simulation written from the text. The first text summed one projection per mode (di, or di + dq for QPSK) and set only tau. T1 and T2 changed it to complex sums that also set the carrier phase and restore nu.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - T1
     - OQPSK with the start timing 1.93 MF samples off and the preamble at step 24, 6 dB. While tau is held, the OQPSK carrier detector sees the I rail at its zero crossings, zero phase error is unstable and a quarter turn is stable. The carrier drifts by 58 degrees before the window that sets the timing and nu takes about 23 Hz of charge, so the burst locks at rotation 1 or in alignment 1 with 39% to 54% of its bits wrong. About 4 in 800 OQPSK bursts at 6 dB, 19 in 400 with a 21 Hz residual.
     - high
     - At the set the carrier phase is corrected by the phase of the alternating component (modulo half a turn) and nu is restored to its value at the previous close.
     - ``model-timing-sweep``, ``curves-short``
     - yes
   * - T2
     - QPSK or OQPSK with the carrier a quarter turn off during the windows. Sums of one projection see only the cosine of the phase error, so no window reaches Tt, the timing is never set, and the burst ends as NO_UW although the four-rotation UW search would have found it.
     - medium
     - The four sums are complex (CI, CQ, SI, SQ in every mode), so the magnitude and the timing estimate do not depend on the carrier phase.
     - ``test-back-*`` (quarter-turn start), ``model-timing-sweep``
     - yes
   * - T3
     - The step that spans the end of the carrier sees the transition, so a window that is only partly preamble is biased by about one step's amplitude: 0.15 MF samples at e = 0 and 0.29 at e = +1.9 with 8 preamble steps, noise-free.
     - low
     - None in the logic, because the loop pulls it in and no burst failed from it. The text states the bias.
     - ``model-timing-sweep``
     - yes
   * - T4
     - Start timing exactly half a symbol off (e = +-2 and +-1.9), noise-free, preamble at steps 0, 8 and 12, every mode and both rates. No fault: BPSK at e = +2 gives C = 484, S = -65,536 and a correction of +2 MF samples, a whole-symbol shift, and the UW lock comes one index earlier at rotation 0 with no bit wrong. OQPSK locks in alignment 0.
     - none
     - None needed.
     - ``model-timing-sweep``, ``test-top-half-symbol``
     - yes
   * - T5
     - A burst detected late, so that the loop start lies inside the preamble. Up to 12 symbols in, every mode locks. From 20 symbols in, BPSK at 1.8 MF samples off ends as NO_UW, and from 28 symbols in no window sets and every mode ends as NO_UW. The frequency and phase windows already fail there without this change, and the case lies outside the detection range that the windows are laid out for.
     - none
     - None needed. The context windows cover bursts first seen within their first 64 carrier symbols.
     - none
     - no
   * - T6
     - A 2,400-baud burst at the band edge with the 100 Hz/s ramp. The mixer removes the offset before decimation, the drift from the frequency window to the set is about 5.5 Hz and the ramp leaves 0.034 rad in the acquisition loop. BPSK with a 21 Hz residual locked in 297 of 300 runs. The failures were the OQPSK ones of T1 and T2.
     - none
     - None beyond T1 and T2.
     - ``curves`` (random offset and ramp), ``test-top-band-edge``
     - yes
   * - T7
     - A correction of up to +-2 MF samples leaves the next job 4 steps at 4,800 baud and 2 at 2,400, and 3 and 1 when it is exactly -2 (the correction is always below +2). Every read stays within the 8 kept samples, the limit of 8 steps per job holds, and the timestamp and the slip-watch reference are taken after the set.
     - none
     - None needed.
     - ``test-back-*``
     - yes
   * - T8
     - The preamble tail test reads beats from before the set when the set comes late in the preamble, which lowers ``8 P / c`` to about 2. BPSK at 1.6 MF samples off gave no NO_UW in 600 runs at 6 dB and one in 600 at 5 dB.
     - low
     - The tail test was removed after the curves on the new acquisition (U4 and U5 below).
     - ``curves``, ``curves-short``
     - yes

Review of the tail test removal and the slip-watch bound
--------------------------------------------------------

With the timing set from the preamble, the preamble tail test of the UW search and its 16 extra beats per context were removed, and the slip-watch bound was to be derived from the loop design instead of the measured wander. Both changes were reviewed before their RTL by one reviewer with only the requirements and the changed specification, with a symbol-level simulation of the timing loop written from the text.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - U1
     - A right BPSK burst of 2,048 data symbols at 4 dB with a clock offset of 0 or +-100 ppm. The first derivation took the detector gain of the alternating preamble for random data and left out the self-noise at the midpoint, which gave a sigma of 0.193 MF samples for e and a bound of 1.0625. The simulation gave 0.28 MF and ended 22 to 28 of 8,000 right bursts as LOST at that bound.
     - high
     - The data gain is 0.654 A per transition (K = 1340 for BPSK, 1895 for QPSK and OQPSK) and var(et) includes the intersymbol interference, which gives sigma 0.245 MF and 1.296 MF at 4.85 sigma. The bound is 1.5 MF samples (98,304). The data rows of the loop table are corrected.
     - ``curves-short``, ``curves``
     - yes
   * - U2
     - QPSK at 4 dB: the text took the noise per rail from the rail amplitude, which gives 0.113 MF where the text stated 0.16.
     - low
     - The noise of one component is ``4096^2 / (2 Es/N0)`` in every mode, and QPSK gives 0.200 MF.
     - none (text)
     - yes
   * - U3
     - A carrier that stops after the last pilot block, or in a payload of 256 data symbols or fewer. The timing wanders once the signal is gone, and at 4 dB the watch trips only a median of 412 symbols after the stop (21% within 256 symbols), at 15 dB none within 256. The burst ends as OK with noise after the stop, and the specification gave no outcome for this corner case.
     - medium
     - The outcome is stated in ``interface.rst``. A test on the amplitude of the window after lock would end such bursts and is not built (see the README's known issues).
     - ``test-top-stop-early``
     - partly
   * - U4
     - A lock one symbol early or late without the tail test. With the default UW, BPSK gives c = 40 and M = 110 early and c = 32 to 40 late, QPSK c = 56 and M = 128 early. Both fail the threshold and the magnitude test with a margin of about 6 sigma at 4 dB. No fault.
     - none
     - None needed.
     - ``curves-short``, ``model-timing-sweep``
     - yes
   * - U5
     - UW sidelobes against the carrier and the preamble with the timing set at the first preamble window or at the 24th preamble step, and a set from noise in the carrier. The largest sidelobe is c = 48 (BPSK) and 54 (QPSK) with the early set, and c of at most 45 with the late set. 4,000 bursts of each at 4 dB and 6 dB with a random set step gave no wrong lock. No fault.
     - none
     - None needed.
     - ``curves-short``, ``model-timing-sweep``
     - yes
   * - U6
     - OQPSK alignment 1 and the pilot checks at offsets -1 and +1 with only the 32 beats of the window kept. Alignment 1 reads the Q of the beat 32 before the new one, the oldest stored beat, before the new beat replaces it, and the pilot windows stay within the stored beats. The Es/N0 window keeps its own Q from before the window. No fault.
     - none
     - None needed.
     - ``test-frame-sync``
     - yes

Review of the far shoulder
--------------------------

The shoulder test was changed before its RTL so that a carrier 900 Hz from a neighbour of up to twice its power, on either side, is a peak in the frames of its preamble (D19). The reviewed version took an eighth of the bin three away off the far bin whenever that bin was stronger than the candidate. The reviewer had only the requirements and the changed specification, and worked the cases in a floating-point scanner and allocator of their own. Each finding was fixed in the specification before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - H1
     - On the falling edge of a data spectrum, where a burst's preamble lines lie, the bin three away towards the centre of the spectrum is stronger than the candidate in most frames. A QPSK burst at 15 dB and -5,661 Hz gave at its lower line, in frame 45, S[k-1] to S[k+3] of 28,739, 56,131, 19,089, 26,717 and 85,076. The plain test fails (16 x 56,131 < 48 x 19,089), the eighth made the far bin 16,083 and the bin a peak, and the line's entry was confirmed on that tenth sighting, 2,420 Hz from the carrier. Lone 4,800-baud bursts at 15 dB gave 21, 20 and 37 second detections in 3,000 (QPSK, BPSK, OQPSK), against 14, 14 and 24 with the plain test.
     - medium
     - The far bin is reduced only when the bin three away is a local maximum (``S[b] >= S[a]`` and ``S[b] >= S[c]``), as a neighbouring carrier's peak bin is. In the model's own run of lone bursts the final rule gives 51 of 6,000 runs at 4,800 baud with a second detection, against 40 with the plain far bin, and the README lists the rest of the rise.
     - ``model-lone-bursts`` (known issue)
     - yes
   * - H2
     - With an eighth, a carrier on its bin centre beside neighbours of twice its power had a far bin equal to its near bin, a quarter of S[k], so S[k] was exactly 4 times its shoulder, 1.25 dB over beta. At 6 dB with such neighbours on both sides, 977 of 1,000 carriers were confirmed.
     - medium
     - The reduction is 3/16 of the bin three away, which gives at least 4.7 times at twice the power.
     - ``scanner-neighbour``
     - yes
   * - H3
     - Two tones 20 dB above a weak bin, at bins 39.55 and 46.45, gave S[40] to S[46] of 819.6, 40.84, 0.978, 1, 0.598, 45.42 and 842.5 times S[43]. Both far bins fell to 0, so bin 43 was a peak although S[42] was 0.978 S[43]. It gave 7 single sightings in 7,200 frames, against none with the plain test.
     - low
     - The reduced far bin is never below a quarter of its own value.
     - ``scanner-neighbour`` (tones 20 dB up at bins 39.55 and 46.45: no peak at bins 41 to 45 in 40 trials of 196 frames, 3 without the quarter), ``test-scanner-model`` and ``shoulder_products_a`` (the shoulder products against the rule)
     - yes
   * - H4
     - The note still gave the capacity figures and the comb's shoulder ratio of the plain test, used ``lo()`` without defining it, and said a neighbour puts at most a quarter of its peak-bin power into the bin beside it, which holds only for a neighbour offset away from the carrier (0.585 at 0.3 bin towards it).
     - low
     - Text rewritten and the capacity runs measured again.
     - ``model-capacity-close``, ``-spread``, ``-two-frames``
     - yes

Review of the screen
--------------------

The allocator's screen was added before its RTL so that a burst's own preamble lines and data spectrum give no second detection. The reviewed version held a screen per busy context, with a reach of 3/4 of the symbol rate, until the context's release. The reviewer worked the cases on a floating-point stand-in of the scanner and allocator of the text, which gave 47 extra detections in 2,000 lone OQPSK bursts at 25 dB without the screen, against 25 of 1,000 in ``model-lone-bursts``. The fixes of K1 to K14 went through a second review (K15 to K23), whose reviewer had the revised text and a list of the first review's faults.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 14 5

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Exists
   * - K1
     - With 32 contexts busy, a 33rd 4,800-baud OQPSK burst at 25 dB is dropped and loads no screen. Its lines open PENDING entries that any sighting can complete. The stand-in gave a second confirmation in 47 of 2,000 such bursts, so one burst counts two drops, or takes a context freed in between and can end as an OK record of a carrier never sent.
     - high
     - Every entry confirmed while its tone lies in a segment holds the screen, TRACKED, DROPPED or IGNORED alike.
     - ``test-allocator`` (a dropped confirmation screens)
     - yes
   * - K2
     - A lone 4,800-baud burst of 256 data symbols whose context ends as NO_UW at the UW limit is released about 20 frames before the burst ends, and its data spectrum is then unscreened. The stand-in gave 14 extra detections in 12,000 such bursts.
     - high
     - The screen lasts to an end frame E worked out at confirmation from the first sighting and the segment's rate and payload length, and the release does not end it.
     - ``model-lone-bursts-no-uw`` (22 of 6,000 runs with a second detection without the screen, none with it), ``test-allocator`` (a screen outlives the release, and ends at E)
     - yes
   * - K3
     - A real carrier's four-frame sum rises over 4 to 5 frames and falls over 3, and each of those frames is screened while it is below a quarter of a confirmed neighbour's S. A BPSK burst 3,450 Hz from a busy bin-centred QPSK burst of the same Eb/N0, starting 30 frames after it with C = 14, was detected in 150 to 160 of 200 stand-in runs, against 200 without the screen.
     - high
     - The reach is 11/16 of the symbol rate (3,300 Hz at 4,800 baud), so that case lies outside it. Within the reach the loss stays, and it is listed among the limits of the rule and in the README.
     - none in the repository (the stand-in)
     - no
   * - K4
     - A reach of 3/4 Rs goes past a burst's band (0.675 Rs). A 2,400-baud BPSK burst 3,450 Hz from a busy 4,800-baud QPSK burst at 0.30 of its power has an Es/I0 of 7.6 dB and was detected in 0 of 200 stand-in runs, against 200 without the screen.
     - medium
     - Reach of 11/16 Rs. A 2,400-baud burst 3,240 Hz to 3,300 Hz from a confirmed 4,800-baud one is still screened, which the text states.
     - ``test-allocator`` (peaks at R and R + 1 at both rates)
     - yes
   * - K5
     - The release follows the record's last word, so a record held in the queue or behind ``m_axis_tready_i`` kept its screen over an empty band. A 2,400-baud burst 8 dB below a burst that had ended, starting 5 ms after it while the sink held its record for 60 ms, was never detected.
     - medium
     - The end frame E of K2, which does not depend on the record stream.
     - ``test-allocator`` (a screen ends at E whatever the release)
     - yes
   * - K6
     - A burst first seen while allocation was disabled had no screen after allocation was enabled, so its lines and data spectrum could be allocated.
     - medium
     - A tone confirmed while allocation is disabled holds the screen. A tone first seen while it is disabled is IGNORED with no screen, which the text states as a limit.
     - ``test-allocator`` (an IGNORED confirmation screens, an IGNORED first sighting does not)
     - yes
   * - K7
     - "The rate of its segment" could be read as the first sighting's segment or the confirmation's, so a model and the RTL could load different reaches.
     - medium
     - The rate of the confirmation's segment, which also sends the init token. A 4,800-baud burst confirmed in a 2,400-baud segment gets the 2,400-baud reach, which the text states.
     - ``test-allocator`` (a commit changes the segment's rate before confirmation)
     - yes
   * - K8
     - The text did not say from which moment a screen applies within a frame, nor the widths of S and of the tone difference.
     - low
     - Entries confirmed by earlier peaks of the same frame screen at once. S is the peak's 34-bit sum, and the difference is that of the signed tones as in the merge.
     - ``test-allocator`` (a weak peak after a confirmation in the same frame, S at the top of its range)
     - yes
   * - K9
     - The figures of ``model-lone-bursts`` and of the capacity runs were those from before the screen, and no make target was named for the margins.
     - low
     - Runs repeated with the screen and the figures replaced.
     - ``model-lone-bursts``, ``model-capacity-close``, ``-spread``, ``-two-frames``
     - yes
   * - K10
     - ``model-busy-line`` was cited but did not exist.
     - low
     - The run was added.
     - ``model-busy-line``
     - yes
   * - K11
     - The scanner's note said the screen keeps every such peak out of the table, although lines above a quarter of the S pass. "About 22 bins" holds at 4,800 baud only.
     - low
     - Text corrected.
     - none
     - yes
   * - K12
     - ``interface.rst`` did not describe the screen, and nothing shows a screened peak but ``CNT_PEAKS``.
     - low
     - ``interface.rst`` has the outcomes under "Bursts near a confirmed burst". No counter was added, so the register map is unchanged.
     - ``test-top-busy-line``, ``test-top-lone-line``
     - yes
   * - K13
     - The reach does not wrap at +-38.4 kHz, where a burst's spectrum wraps in the complex band.
     - low
     - No wrap, as in the merge. Bursts lie within +-14 kHz.
     - none
     - yes
   * - K14
     - A burst that starts on a busy burst's line after the line's own entry merges into that entry and takes its first sighting, so its start sample can lie about 90 symbols before its carrier and its record is then likely NO_UW. The text claimed more than one detection and one record.
     - low
     - The text claims one detection and one record, and states the start estimate.
     - ``model-busy-line``
     - yes
   * - K15
     - Second review. A tone first seen while allocation is disabled is IGNORED and never sighted C times, so it took no screen. With allocation enabled during its carrier, its lines and data spectrum start unscreened entries, which can be allocated and end as records of a carrier never sent.
     - high
     - An IGNORED entry with no screen counts its sightings as a PENDING one does and takes its screen at its C-th sighting within 24 frames, staying IGNORED with no counter.
     - ``test-allocator`` (a tone first seen while allocation is disabled screens after C sightings)
     - yes
   * - K16
     - A tone that has left every segment at its confirmation took no screen. A carrier at +13,990 Hz with segments up to +14,000 Hz can have its strongest sighting pushed out of band by the interpolation bias, and its lines and data spectrum then lie in the segment unscreened.
     - high
     - Such an entry takes the screen with its own rate (that of its first sighting) and the longest payload, P = 2,048.
     - ``test-allocator`` (an out-of-band confirmation screens)
     - yes
   * - K17
     - Merging every peak into a confirmed entry until E hides later bursts on its tone. At 2,400 baud with a payload length of 2,048, a carrier that stops after 300 data symbols leaves about 0.8 s in which a new burst within 450 Hz is never detected, and a burst following another on the same tone at 4,800 baud loses 7 frames and at 6 dB with C = 14 is never confirmed.
     - high
     - Screens are kept in a table of their own, and confirmed entries merge and age by their last sighting as before the screen, so a tone that has stopped frees its entry three frames later. The revision first tried a merge end six frames after the carrier, which K24 replaced.
     - ``test-allocator`` (a later burst on the tone of an aged-out confirmed entry, a screen outliving its entry)
     - yes
   * - K18
     - The text put the loss of a carrier beside a confirmed neighbour at a quarter to a half of its S. With C = 14 at 4,800 baud, a carrier below about a third of the neighbour's S passes the screen in only 12 or 13 of its 20 frames in the reviewer's noiseless model, so it is never confirmed.
     - medium
     - The limit is stated from a third of the neighbour's S, with C = 14 and C = 10 given apart. Not screening the peaks of an existing PENDING entry would bring the lines' entries back (6 of 12,000 lone bursts on the model), so that was not taken.
     - none in the repository (the reviewer's noiseless model)
     - no
   * - K19
     - The text gave no widths for E, M and the counts behind them, or how ``f > E`` behaves at the wrap of the frame index, although an entry can now live 594 frames, and the bank table still gave the tone entry's old width.
     - medium
     - The RTL holds the frames left to E as a count stepped with the frame marker, as it steps the last sighting and the age. The bank table gives the new widths.
     - ``test-allocator`` (E across the wrap of the frame index)
     - yes
   * - K20
     - An entry begun before its own carrier, as when a burst merges into another burst's line entry, ends its screen early by as much, up to 14 frames for the start estimate of about 90 symbols the text cites.
     - low
     - Stated among the limits.
     - ``model-busy-line``
     - yes
   * - K21
     - The reach lies only 60 Hz (4,800 baud) and 30 Hz (2,400) outside a burst's band, against an error of the frozen tone of up to 34.5 Hz and a ramp of up to 98 Hz over a long burst.
     - low
     - Kept. The data spectrum at its band edge holds little power, and a wider reach screens more real neighbours (K3, K4). ``model-lone-bursts`` gives no second detection in 48,000 runs, which have no ramp.
     - ``model-lone-bursts``
     - yes
   * - K22
     - Dropped and ignored entries now stay until E, so with 32 bursts tracked and 16 dropped on air, a context freed by an early NO_UW record finds no free entry for a new tone, which counts only in ``CNT_TONE_FULL``.
     - low
     - Screens have a table of their own (K24), so the tone table fills as before the screen. With more than 48 screens due at once a later confirmation loads none, which the text states.
     - ``test-allocator`` (48 screens in use)
     - yes
   * - K23
     - Text: "not detected until the end frame" read as a later detection, which often never comes, the outcome for a burst longer than its segment's payload length was only in ``architecture.rst``, "its S" was ambiguous, and sps was not given next to the formula for E.
     - low
     - Text rewritten in both notes.
     - none
     - yes
   * - K24
     - Found while building the RTL of the revision. With screens held by the tone entries until E, the 48 steady tones of ``test-top-tone-full``, sighted C times while allocation was disabled, held the table past the frame of the test's burst, which then found the table full and gave no record. With the merge end of K17, a steady confirmed tone still seen after M started a new entry and could be allocated again before its floor thawed.
     - high
     - Screens live in a screen table of 48 of their own, loaded at the lowest free slot, and the tone entries age by their last sighting as before. A TRACKED entry ages out only after six frames without a sighting, so a carrier hidden for three to six frames right after its confirmation is not confirmed again (12 runs of ``model-busy-line`` at 2,400 baud gave a burst two records without it).
     - ``test-top-tone-full``, ``test-allocator`` (a steady confirmed tone never allocated again, a TRACKED entry kept through six frames)
     - yes

Risk
----

Short payloads still carry the main risk. With the timing and carrier phase set from the preamble, ``curves-short`` gives no record with status OK and a wrong payload from 6 dB up, but at 4 dB a few QPSK and OQPSK bursts of 2,100 still end that way (see the README's known issues). The two events that no test after the UW can see are a carrier that stops where no pilot block follows (U3) and a half-symbol jump of an OQPSK signal, and both hold back the release.
