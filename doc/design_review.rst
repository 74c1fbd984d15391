Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it. Each row is a fault they showed with a concrete case, the fix that went
into the architecture, and the test or run that covers it. A second review
of the plan added the rows marked R2. The rows marked R3 record faults in
the loop arithmetic found after the loops unit was built, and the row
marked L1 a fault found in later work on the search, in the same form. The
changes those rows brought, and the lane array that adds instead of
multiplying, were reviewed again in the same way, and the rows marked R4
are what that review found. The lane array and the block schedule gave no
fault. The fixes of R4, and the area rework of the correlator, host, channel
manager, loops and search, were reviewed once more, and the rows marked R5
are what that review found. It showed no fault in the RTL's logic or
arithmetic. The replica streams were then changed to hold the first code
word and to open a pass only on a complete preload, and a review of that
plan gave the rows marked R6. The ACQ rate check and the loops' limit on
the code rate word then closed R6-2 and a code period shorter than a
block, and a review of those two changes gave the rows marked R7. A review
of the top of the admitted code rate range, near half a chip a sample, gave
the rows marked R8.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A TRK naming an ACQ's peak is issued right after the ACQ and reaches
       the channel manager while the search still captures, so it uses an
       older result or is rejected at random.
     - high
     - 16-bit ACQ tags. A TRK whose tag is not in the result table is
       rejected with ``TAG_NOT_FOUND``.
     - ``tb-acq_tag`` (TRK before the result record is rejected, after it
       accepted). Handoff lookups by tag in ``test-search``.
   * - DR-2
     - With a 4.092 MHz IF and D = 40 the snapshot integrate-and-dump has
       nulls at multiples of 1.023 MHz and erases the signal.
     - high
     - The snapshot writer removes the IF with its own NCO before
       integrating.
     - ``tb-acq_bpsk`` (1,023-chip code at spc 2 with a 4.092 MHz IF,
       acquired, handed off and locked). Snapshot words with a non-zero IF
       against an independent computation in ``test-ingress``.
   * - DR-3
     - E1C, fold 4, true phase 3,000 chips. The folded peak gives 954 chips
       and the handoff is 2,046 chips off three times in four.
     - high
     - L unfolded verification passes per held peak on the same snapshot.
     - ``tb-acq_fold2`` and ``tb-acq_fold4`` (true phase in each quarter,
       the TRK start phase checked by LATCH), and the same cases in
       ``test-search``.
   * - DR-4
     - A SYNC with follow-on settings is followed by a secondary-epoch
       RECFG. The RECFG fires on an unsynchronised counter, is overwritten,
       or blocks every channel's commands.
     - high
     - Secondary-epoch RECFG is rejected until the code is wiped. During
       sync RECFG may not change tcoh. The follow-on arms when the shadow
       is free.
     - ``tb-sync_dr4`` (that sequence rejected, and a bandwidth RECFG at
       a code epoch during sync accepted with the sync completing).
   * - DR-5
     - A 250 Hz Doppler error on L5 moves the code up to 0.93 chip over the
       0.43 s search, so half the handoffs start more than half a chip off.
     - high
     - Refinement passes either side of each held peak (see R2-5).
     - ``tb-acq_bin_edge`` (handoff within half a chip, channel locks),
       ``tb-acq_handoff_spc1`` at one sample a chip, and the bin-edge case
       in ``test-search``.
   * - DR-6
     - Twenty ACQs at cold start fill the search queue, and the TRK and
       ABORT behind them wait 0.42 s per search.
     - high
     - An ACQ that finds the search queue full is rejected as busy. ABORT
       bypasses the queue.
     - ``tb-acq_burst`` (eight ACQs, a TRK and an ABORT behind them) and
       the queue-full case in ``test-search``.
   * - DR-7
     - A second RECFG lands in the slot that applies the first. The
       correlator applies the first and the manager later activates the
       second at a block boundary, splitting a generation.
     - high
     - No shadow write while the channel's slot runs. The swap report names
       the shadow version applied.
     - ``tb-recfg_epoch`` and ``tb-recfg_epoch_clock`` (RECFGs into the
       slot of a pending swap and on the epoch clock), the shadow-write
       assertion of the channel manager checker in every run.
   * - DR-8
     - A loop update for a re-tasked channel lands after the TRK and
       overwrites the new NCO words. A STOP during a long sync leaves the
       spare regions busy.
     - high
     - Updates and sync results carry the task number and stale ones are
       dropped. The first dump of a task reseeds the loop. STOP and TRK
       cancel a sync job.
     - ``tb-retask_in_flight`` (loop update of the old task dropped by
       task number), ``tb-sync_dr8`` (STOP mid-sync then a new long SYNC
       accepted, TRK during correlation drops the result). Cancel during
       accumulation and correlation in ``test-sec-sync``.
   * - DR-9
     - A front-end reset during an L5 capture ends the capture but the
       search waits for words forever.
     - high
     - The ingress reports the abort. The ACQ is answered with an error and
       the snapshot is invalid.
     - ``tb-acq_fe_reset`` (front-end reset mid-capture, reuse rejected,
       a fresh ACQ works), front-end reset mid-capture in
       ``test-ingress``, gap mid-search in ``test-search``.
   * - DR-10
     - A CMD_PUSH accepted just before a core reset never gets its
       response, and a record burst cut after three beats splices into the
       next.
     - high
     - ``core_rst_n`` is ARESETn of both AXI ports, so the interconnect is
       reset with the block.
     - ``tb-core_reset`` (reset mid-burst and one cycle after a CMD_PUSH,
       accesses in the first cycle after reset, the bus models reset with
       the block).
   * - DR-11
     - PLL 10 Hz at 20 ms (Bn·T = 0.2) gives 15.7 Hz of noise bandwidth,
       and 5 Hz at 100 ms diverges.
     - high
     - Discrete-time gains from a correction table up to Bn·T = 0.5, and a
       larger Bn·T is rejected.
     - Noise bandwidth at Bn·T 0.01, 0.2 and 0.5 in ``test-loops``, and
       ``BAD_BANDWIDTH`` in ``tb-field_checks``.
   * - DR-12
     - The PLL variance target cannot be met at 1 or 4 ms because the
       Costas loop slips at 25 dB-Hz.
     - high
     - The target is measured on a wiped pilot at tcoh = 20 ms with the
       four-quadrant discriminator.
     - ``make pll-variance``. Two of eight points miss the target, see
       the known issues.
   * - DR-13
     - At 10 Hz and 1 ms the integrator increments are below one NCO LSB,
       leaving a dead zone of ±0.33 rad.
     - high
     - At least 16 fraction bits below the NCO LSB in the filter state.
     - A held 0.1 rad error at 10 Hz and 1 ms drives the carrier word as
       predicted in ``test-loops``.
   * - DR-14
     - Taps of ±31 samples need 1,086 replica samples a block, which leaves
       no time to load the next context within 136 clocks.
     - medium
     - The last 31 replica samples are saved in the context and the next
       context and code words are prefetched early.
     - The correlator checker asserts that every slot is exactly 136
       clocks in every run, including ``tb-all_channels_full`` at maximum
       spacing and ``tb-code_wrap`` with wraps at a slot boundary.
   * - R2-1
     - A RECFG swap raises the generation, so the loop update computed
       from the dump that closed the old generation is dropped as stale and
       the NCO misses one correction.
     - high
     - Stale updates are found by a task number that only TRK and STOP
       change. The generation only tags records.
     - ``tb-recfg`` and ``tb-recfg_epoch``: the model applies the closing
       dump's update after every swap and checks every later dump bit-
       exactly.
   * - R2-2
     - A RECFG during an 18 s sync raises the generation, the sync result
       is dropped as stale, and the channel stays in sync for good.
     - high
     - Sync results are matched by task number, which RECFG does not
       change.
     - ``tb-sync_dr4`` (a RECFG swap during accumulation, the result still
       applied) and the generation cases of ``test-sec-sync``.
   * - R2-3
     - A front-end reset during the passes of a search leaves results
       whose time base misses the lost samples, and TRK from them tracks
       noise.
     - high
     - On every gap or front-end reset the search invalidates the snapshot
       and every stored result and ends a running search with an error.
     - ``tb-acq_fe_reset`` (a front-end reset during the passes empties
       the result table) and gap mid-search in ``test-search``.
   * - R2-4
     - Firmware reads a write pointer that runs ahead of the DRAM writes
       and reads stale slots.
     - high
     - ``RING_DONE`` advances only over records whose write responses have
       arrived in order, with one AXI ID.
     - ``tb-ring_done_order`` (burst data committed only at its write
       response, long response latencies).
   * - R2-5
     - Refinement at a quarter step either side leaves a quarter step of
       Doppler error, not an eighth.
     - medium
     - Refinement at plus and minus 1/8 and 3/8 of a step, which leaves at
       most an eighth of a step.
     - ``tb-acq_bin_edge`` and the refinement fields of every record in
       ``test-search``.
   * - R2-6
     - The post-passes put a 1,023-chip search 14% over the pass formula
       and under 95% lane use, hidden by adding them to the formula.
     - high
     - No unfolding pass at fold 1, and the per-peak work shares passes.
       The target is measured against the requirements' formula.
     - ``make search-targets``: 85 passes (84 main and one refinement),
       cycles +2.33% against the requirements' formula of main passes
       only.
   * - R3-1
     - At the SYNC follow-on from 1 ms to 20 ms the last 1 ms update adds a
       proportional correction per sample for 40,920 samples, but its words
       stay in force for the 818,400-sample interval, so the correction is
       applied 20 times over and the first 20 ms dump was 67 degrees off in
       the top-level sync test. A RECFG to a longer tcoh inside an interval
       had the same effect, because the truncated dump made no update.
     - high
     - The proportional gains are scaled by *N* / *N*\ :sub:`next`, the
       rate is rescaled by *N*\ :sub:`next` / *N* and the frequency
       advances by the mean of the two rates. A truncated dump makes an
       update with zero discriminators (Loop arithmetic, Interval changes).
     - ``test-loops`` checks every update bit-exactly with random next
       interval lengths and truncated dumps, and ``test-loops-continuity``
       follows the carrier phase error across tcoh changes at 1 g. The
       top-level loop updates are checked against the top model in
       ``tb-sync_l5q`` and ``tb-recfg_epoch``.
   * - R3-2
     - On a 1.023 Mcps code at 40.92 Msps with an early spacing of 4
       samples (0.1 chip) the DLL discriminator slope is 1 / (2 - 2Δ) =
       0.56 of the one-chip slope, so the code loop runs well below its
       commanded bandwidth, and above it for spacings beyond half a chip.
     - medium
     - The DLL gains carry the spacing factor σ = 2 - 2Δ from the early
       spacing and the code rate, held at 1/8 from 15/16 chip on (Loop
       arithmetic, Gains).
     - ``test-loops`` checks the gains bit-exactly at random spacings, and
       ``test-loops-dll-spacing`` measures the DLL noise bandwidth with the
       early and late taps half a chip apart.
   * - L1
     - At one sample a chip the handoff rounds the code phase to the nearest
       lane, which allows half a chip. A noise-free sweep of the reference
       model over sub-sample code offsets reached 0.513 chip.
     - high
     - The refinement pass also refines each held peak's code phase from
       the centre lane of its winning group and the two neighbours, by
       constant-multiple compares to an eighth of a lane (Code refinement in
       the Post-passes section), and the handoff starts from that phase.
       BPSK at spc 1 and 2 then stays within a quarter chip.
     - ``tb-acq_handoff_sweep1`` and ``tb-acq_handoff_sweep2`` (BPSK
       codes at sub-lane offsets at spc 1 and 2, handoff within a quarter
       chip), ``tb-acq_handoff_spc1``, and the code refinement field of
       every record in ``test-search``.
   * - R4-1
     - A truncated dump advances *F* by the mean of the old and rescaled
       rate, ρ (*N* + *N*\ :sub:`next`) / 2, but the new interval's middle
       lies only *M* + (*N*\ :sub:`next` - *N*) / 2 samples past the old
       one, where *M* is the truncated length. On L1 at 51 Hz/s with tcoh
       20 ms and a 10 Hz PLL, a code-epoch RECFG of a bandwidth 1 ms into an
       interval leaves *F* 0.97 Hz high for the whole next interval, and a
       model of the loop gives an 11.6 degree peak phase error (0.17 degree
       with the right advance). At tcoh 100 ms and 1 Hz the step is 5 Hz
       and the loop slips.
     - high
     - *F* advances by *R*' (2\ *M* + *N*\ :sub:`next` - *N*) / (2\ *N*).
       The state keeps the low 24 bits of the last epoch time, *M* is the
       difference to the dump's, and the mean-rate advance is reduced by
       S(*R*', q) with q = (*N* - *M*) / *N* from one more ratio operation
       (Loop arithmetic, Interval changes). The term is zero for every
       untruncated dump, so that path is unchanged bit for bit.
     - ``test-loops-truncated-swap`` cuts 20 ms and 100 ms intervals 1 ms in
       at 51 Hz/s and checks the new carrier word and the phase error
       against the run without the cut, with every update checked
       bit-exactly against the model, as ``test-loops`` does for random
       dumps.
   * - R4-2
     - The spacing factor σ = 2 - 2Δ fits a BPSK correlation, but BOC(1,1)
       and TMBOC channels are tracked with a BOC replica, whose main lobe
       1 - 3\|τ\| gives the discriminator slope 3 / (2 - 6Δ). For E1C at
       40 samples a chip with an early spacing of 4 samples the loop gain is
       3.9 times too high, and a model of the loop gives 4.8 times Bn at
       Bn·T = 0.1 and an unstable loop at 0.5. From 14 samples on the BOC
       slope changes sign.
     - high
     - The dump carries the replica modulation, and a BOC(1,1) or TMBOC dump
       takes σ = (2 - 6Δ) / 3, which follows the admitted spacings down to
       the lobe edge (Loop arithmetic, Gains). TRK and RECFG reject 3 × *d*\ :sub:`1` at or
       above the samples per chip for a BOC descriptor with
       ``BAD_SPACING``. A TMBOC dump takes σ = 66/179 - 2Δ instead, because
       inside 1/12 chip its main lobe is 1 - (179/33)\|τ\|, and TRK and RECFG
       also reject 12 × *d*\ :sub:`1` at or above the samples per chip on a
       TMBOC descriptor, where the BOC(6,1) chips flatten the slope.
     - ``test-loops-boc-spacing`` measures the BOC(1,1) DLL noise bandwidth
       at spacings of 0.05 and 0.1 chip, and ``tb-boc_spacing`` checks the
       rejects and the updates of an accepted BOC channel at the top level.
       ``test-loops-tmboc-spacing`` measures the TMBOC DLL at 0.025 and 0.05
       chip, ``tb-tmboc_spacing`` tracks a TMBOC channel at two spacings with
       every update checked against the model, and ``tb-tmboc_spacing_checks``
       checks the TMBOC rejects.
   * - R4-3
     - The correction table and the bandwidth measurements apply an update
       from the first sample of the next interval, but the NCO takes it from
       the next block, up to 1,024 samples later. At 1 ms a model gives
       1.040 times Bn at Bn·T = 0.5. With the shortest interval the
       specification admits (1,023 chips at 2 samples a chip, one period,
       2,046 samples) it gives 2.88 times Bn at 0.5.
     - medium
     - No change to the arithmetic and no new reject. The cases need a
       bandwidth (500 Hz and 10 kHz) far beyond the 31.875 Hz that a
       bandwidth field can hold. At that limit the lag raises the noise
       bandwidth by at most 0.27% at every admitted tcoh and Bn·T, with the
       worst lag in every interval. The specification states the lag and
       the bound (Loop arithmetic, The correction table), and the table
       generator checks the bound.
     - ``test-loops-update-lag`` and ``test-loops-update-lag-worst`` measure
       the PLL and DLL noise bandwidth at 31.875 Hz on 2,046 samples and at
       1 ms with the block lag and with a lag of 1,024 samples.
   * - R4-4
     - The worked example of the code refinement uses a lane rate
       *R*\ :sub:`b` and an input rate *R*\ :sub:`in` that no single ACQ
       can produce together, so a directed test cannot be built from it.
     - low
     - The example now follows one ACQ: a 1,023-chip code at *s* = 1 and
       ``NL`` = 64 with a descriptor of 40 samples a chip, chip rate word
       0x0666_6666 and carrier ratio 0x002A_8E4C, and bin 6 of a search
       from 0xFFFC_CC00 in steps of 0x0000_CD00. *R*\ :sub:`b`, Φ\ :sub:`r`,
       Φ\ :sub:`c`, *R*\ :sub:`in` and the handoff phase are all derived from it.
     - The example's figures were recomputed with the bin words, code
       refinement and handoff functions of the reference model of
       ``test-search``. No directed test runs this ACQ.
   * - R5-1
     - With the loop state and dump FIFO on RAM macros at every size, the
       proof of the loops dump FIFO read the wrapper's macro tiles, which it
       has no model of, and its engine stand-in lacked the engine's two new
       ports. The proof stopped at elaboration, so nothing showed that no
       dump is lost or duplicated.
     - medium
     - The stand-in has the new ports, and the proof reads the RTL with
       ``SYNTHESIS`` undefined, so the RAMs are the wrapper's flop models.
     - ``make formal`` (``loops_dump`` order, payload and reach).
   * - R5-2
     - Every simulation and proof uses the flop models of ``ppy_ram_1p``
       and ``ppy_ram_1r1w``, while the synthesized design puts the loop
       state, the dump FIFO, the host command queue, the search ACQ queue,
       acknowledgment FIFO, handoff store and power banks, the code memory
       and the snapshot in macros. The tiles' read timing, the tiling in
       depth and width, and reads that meet a write are not exercised.
     - low
     - Cycle models of the eighteen ASAP7 tiles, written from the
       platform's LEF and Liberty views, replace the macros when
       ``PPY_RAM_TILES`` selects the tile branch in simulation. The views
       define no read data for a one-port write cycle, over idle clocks or
       for a read and a write of one address at one edge, so the models
       return random bits there. Both wrappers now leave those reads
       undefined instead of promising the old word. The models keep the
       tiles' one-clock read timing but not their delays, which the timing
       runs check. The proofs still read the flop models.
     - ``make test-ram-wrappers`` compares every read of six wrappers split
       in depth and width with a reference array. ``make test-ram-tiles``
       runs it and the ingress, code memory, loops, correlator, channel
       manager, secondary sync, host and search unit tests on the tiles.
       All pass except the channel manager, whose unit test still expects
       the older TMBOC spacing limit. With that one check set to the
       specification's limit, its six runs pass on the tiles. The run takes
       about 18 CPU-minutes, so only ``make test-ram-wrappers`` is in
       ``make test``.
   * - R6-1
     - Fold 4, len 1,024, spc 1, a window from chip 300 (at or above
       len / *L*) and a signal at chip 305. The main passes started the
       replica at the unreduced window start, so the lane phase Φ of the
       peak pointed at chip 305 while its folded phase was 49, and the
       unfolding pass counted the resolved phase from the folded phase and
       reported 49. A window that runs on past the folded phase count was
       off by *P*\ :sub:`f` in the same way even when it starts below
       len / *L*. The handoff, built from Φ, was right.
     - high
     - The first group starts at the window start reduced modulo the
       folded phases, each held peak keeps its lane index *u* (a wrapped bit
       on the folded phase), and the unfolding counts the resolved phase
       from *u*. The specification states the rule in Main passes.
     - ``tb-acq_fold_window`` and ``tb-acq_fold_window_cross`` (fold 2 and
       4, spc 1 and 2, windows at and above len / *L*, across a multiple of
       it and below it, against the model and the true phase, and the
       handoff through TRK and LATCH), ``make test-search`` (three window
       cases), and ``tb-random_s3``, whose sideband fold 4 search from
       chip 384 of a 512-chip code showed the same fault.
   * - R6-2
     - The ACQ checks put no bound on the replica rate. A descriptor of 40
       samples a chip with ratio 0x4000_0000 and a first Doppler word of
       0x4000_0000 at spc 1 gives 3.5 chips a sample, so a step can land in
       a word that the primed rule did not ask for, and a large negative
       Doppler moves the stream backwards to the wrong word.
     - high for admitted settings that no real signal reaches
     - The ACQ is refused ``BAD_RATE`` when a bin's Doppler word leaves the
       signed 32-bit range or its rate leaves 0 to 2\ :sup:`33` - 1, so a
       stream moves forward by less than two chips a sample. The command
       checker tests the first and the last bin on a serial multiply-add.
     - ``tb-acq_rate_limit`` and ``tb-acq_rate_limit_full`` (the rates
       above, both edges of each limit, last-bin and wrapping sweeps,
       refused ACQs that change no state), ``make test-search`` (the limits,
       the check latency and the fastest admitted rate on codes of 1 to 4
       chips), the rate and carry assertions of the search checker, and
       ``tb-random_rates1`` and ``tb-random_rates2``.
   * - R6-3
     - The plan said a sub-stream asks for its next word in the clock after
       it moves into a new word. A copy for the next group of a bin taken
       while the running unit's read of that word is still pending would
       then never get it, and the preload would never be done.
     - low (text)
     - The design asks for every missing word in every clock from a unit's
       load until the swap that ends its running pass, so a copy asks
       again. The microarchitecture now states that rule.
     - ``make test-search`` and ``tb-acq_fold_min_interval_full`` run
       searches with two groups a bin at the shortest interval. No test
       delays ``preload_done`` by only a few clocks.
   * - R6-4
     - The cycle target holds at the measured setting (1,023 chips, spc 2,
       21 bins, +2.33%) only. The refinement pass and the drains are a fixed
       cost of about 4,000 clocks there, which at spc 1 with 21 bins is
       about +6.5% and with 9 bins about +15%.
     - medium
     - None. Listed in the known issues.
     - ``make search-targets`` measures the setting above only.
   * - R6-5
     - The specification gives the cycle count and post-pass timing only
       approximately, not the fields of a truncated record or an invalid
       peak, says that ABORT acts in its own clock where the design acts
       two clocks after the search takes it, and leaves a sample gap outside
       the passes undefined, so a model cannot predict these bit for bit.
     - low
     - None yet. Listed in the known issues.
     - The testbench's model checks the cycle count within a window.
   * - R7-1
     - A refined Doppler word can leave the signed 32-bit range (two bins
       from 0x4000_0000 with step 0x3FFF_FFFF, refined at +3/8 step in bin
       1), and the specification did not say whether it wraps, so the TRK
       handoff from that peak could be accepted or refused ``BAD_RATE``.
     - medium
     - The specification now states that the refined word wraps modulo
       2\ :sup:`32`, as the design and the model compute it.
     - None drives a refined word past the range.
   * - R7-2
     - A 1-chip code at 1.5 chips a sample crosses the code end twice in one
       replica step, which a single subtraction of len would get wrong.
     - medium
     - None needed. The chip step returns chip 0 for a 1-chip code, and for
       2 chips or more one subtraction is enough.
     - ``make test-search`` runs the fastest admitted rate on codes of 1, 2,
       3 and 4 chips against its reference.
   * - R7-3
     - The plan had no hardware for the new check, which needs two
       32 × 32 products and two decimation products, and the search's
       shared multiplier is busy during the main passes.
     - medium
     - A multiply-add of its own in the command checker, 32 × 8 a clock
       with the product registered, decides an ACQ in 14 clocks. The
       specification gives the dispatcher's wait as 15 clocks for an ACQ.
     - ``make test-search`` checks that every ACQ is decided in 14 clocks
       and every ABORT in 2, and ``tb-acq_rate_limit`` pushes refused ACQs
       behind a running search.
   * - R7-4
     - At the new limit a code period is exactly 1,024 samples, so every
       epoch can fall on sample 0 of a block, inside the lookahead of the
       slot before it, and periods of 1,025 to 1,055 samples put a second
       wrap in one slot's generated range. Swaps at such epochs had never
       been run.
     - medium
     - None needed. Swaps, truncation, the sync restart and wipe and
       LATCH at these epochs all match the specification.
     - ``tb-block_start_epochs``, ``tb-block_start_epochs_full``,
       ``tb-block_start_epochs_s2`` and ``tb-block_start_epochs_dll``
       (epochs on samples 0, 1 and 1,023, periods of 1,025, 1,030 and 1,055
       samples, a live DLL at the limit).
   * - R7-5
     - The plan's dump carried no code length, so the loops could not form
       the limit.
     - low
     - The dump carries ``code_len`` from the code configuration in force
       for the interval, and the loop engine clamps the word in the last
       stage of its adder.
     - ``make test-loops-main`` (64- and 511-chip channels at the limit,
       pushed up and down, and a 512-chip channel above 511 × 2\ :sup:`22`),
       ``tb-trk_rate_limit`` and ``tb-trk_rate_limit_full``.
   * - R7-6
     - The width of the sum inside the code rate clamp was not stated. A
       sum past 2\ :sup:`63` clamps to the limit if taken exactly but to 1
       if it wraps.
     - low
     - The specification takes the sum exactly and saturates it to s64
       before its bits 63:32 are read, so a sum past 2\ :sup:`63` - 1
       writes 2\ :sup:`31` - 1 (see R8-1).
     - ``make test-loops-main``, ``make tb-trk_rate_top`` and
       ``make tb-trk_rate_top_full``.
   * - R7-7
     - The specification does not say whether the old task writes a last
       dump when its closing epoch is the first sample of the block in
       which a TRK starts the new task on a running channel.
     - low
     - None yet. Listed in the known issues.
     - None. ``tb-block_start_epochs`` stops and re-tasks a channel whose
       epochs fall on sample 1, not sample 0.
   * - R7-8
     - The plan's read budget of the replica streams was argued at about
       one chip a sample only. At almost two chips a sample the slack is
       a few clocks.
     - low
     - None needed. At the fastest admitted rate a running sub-stream's
       next word arrives 7 clocks before it is needed, and at the shortest
       coherent interval the preload ends 29 clocks early at 64 lanes and
       27 at 512 lanes. The microarchitecture gives these figures.
     - ``make test-search`` and ``make search-targets`` run the fastest
       admitted rate.
   * - R8-1
     - A 1,023-chip code at two samples a chip runs at the code rate word
       0x7FFF_FF00, which TRK admits, and its first dump reseeds *C* to
       0x7FFF_FF00 × 2\ :sup:`32`, 255 words below 2\ :sup:`63`. A DLL
       correction of 8,900 words took the sum inside the word's clamp past
       2\ :sup:`63`. Its bits 63:32 then read 0x8000_21C4, a negative s32,
       so the word written was 1 and the channel was lost. A push that took
       *C* itself past 2\ :sup:`63` wrapped the state to near
       -2\ :sup:`63` as well.
     - high for admitted settings that no real signal reaches
     - *C* and the sum inside the clamp saturate to s64 in the order of
       Loop arithmetic, Filter update: *C*' = sat(sat(*C* +
       T(*e*\ :sub:`d`, *k*\ :sub:`2`)) + dW · ``carrier_ratio``), and the
       word comes from sat(*C*' + T(*e*\ :sub:`d`, *k*\ :sub:`1`)). The
       loop engine's adder has a saturating add, whose overflow is decided
       in its last stage from the registered operand signs, and the code
       loop runs its three adds in that order. From 512 chips on,
       *C*' = 2\ :sup:`63` - 1 gives exactly the word *W*\ :sub:`max` =
       2\ :sup:`31` - 1, so *C* never winds up above the word, and the word
       falls on the first update after the DLL error turns.
     - ``make tb-trk_rate_top``, ``make tb-trk_rate_top_full`` and
       ``make test-loops-main``.
   * - R8-2
     - A 1,023-chip code at two samples a chip runs at 0x7FFF_FFFF with a
       RECFG pending at the next code epoch. A block starts at chip 511
       with the fraction 0xC000_0000, 512 whole chips before the code end.
       The block reaches 0xC000_0000 + 1,023 × 0x7FFF_FFFF = 512.25 ×
       2\ :sup:`32` - 1,023, so its epoch is on sample 1,023 and the swap
       is due there. The epoch scout called every channel with 512 chips or
       more to go out of reach, so ``a_scout_first_epoch`` failed, and
       without the checker the swap came one code period (2,046 samples)
       late. A 512-chip code at this rate starts each block at chip 0 while
       its epochs stay on sample 1,023, for up to 2\ :sup:`21` blocks
       (52 s), and no swap lands in that time.
     - high for admitted settings that no real signal reaches
     - The scout calls a channel out of reach only when more than 512
       whole chips are left, and the bisection decides at 512. A block
       moves the code 1,023 × rate, just under 511.5 chips, so 513 chips
       left never reach an epoch, and 512 reach one only on sample 1,023,
       from the rate 0x7FDF_F7FE up (at 0x7FFF_FFFF with a fraction of
       0x8000_03FF or more). The microarchitecture's Setup and the epoch
       scout section gives this reach.
     - ``make tb-epoch_last_sample``, ``make tb-epoch_last_sample_full``,
       ``make tb-epoch_last_sample_random``,
       ``make tb-epoch_last_sample_random_full`` and
       ``make test-correlator``.
   * - R8-3
     - Two sentences of Loop arithmetic, Filter update stopped being true
       once sums into *C* saturate. With *C* at 0x7FFF_FFFF ×
       2\ :sup:`32` and ``carrier_ratio`` 0x8000_0000, a carrier step of
       +1,000 words saturates *C*, and the step back leaves the word at
       0x7FFF_FE0B, so the code rate no longer follows ``carrier_ratio`` ·
       carrier word. A ``carrier_ratio`` of 0xFFFF_FFFF with a carrier
       swept down by half the sample rate takes *C* to -2\ :sup:`63`, so
       saturation does not matter only at the top of the range.
     - low (text)
     - The specification says that the code rate follows the carrier until
       a sum into *C* saturates, and gives both cases.
     - ``make test-loops-main`` takes *C* to 2\ :sup:`63` - 1 and to
       -2\ :sup:`63` by carrier aiding and back, bit-exactly against the
       model.
