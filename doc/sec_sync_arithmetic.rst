Secondary sync arithmetic
-------------------------

The sync unit finds the phase and polarity of a pilot's secondary code once
the channel tracks the primary code. For each job it folds the prompt I of
K × Ns consecutive code periods into Ns per-bit sums, correlates those sums
against the local secondary code at every delay, and reports the delay with
the largest magnitude. This section defines that arithmetic bit-exactly.
Everything is integer. ``a >>> k`` is an arithmetic shift right (the floor of
a / 2\ :sup:`k`) and ``clamp(v, lo, hi)`` is saturation.

Jobs
~~~~

The channel manager sends one job per SYNC. A job names the channel *c*,
the channel's task number *t*, the secondary slot, the length Ns (2 to
1,800) and K (1 to 7). A job with ``cancel`` set ends the channel's job.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - start, channel has no job
     - the job starts with the channel's next prompt of task *t*
   * - start, channel has a job
     - the old job ends without a result and the new one starts
   * - cancel, channel has a job
     - the job and its pool regions are freed in the clock after the cancel, and no result follows
   * - cancel, channel has no job
     - no effect
   * - start with Ns above 128 while ``sync_mgr_long_busy`` is high for another channel
     - the manager must not send it, and the unit drops it and the checker reports it

A job is accepted in the clock where ``mgr_sync_job_valid`` and
``sync_mgr_job_ready`` are both high. The job counts prompts that reach the
port in the same clock or later, so a prompt that arrives together with the
job is the job's first. ``sync_mgr_job_ready`` is low during reset and in the
first clock after it, and high otherwise.

A job with Ns up to 128 uses pool region *c*. A longer job uses the 16 spare
regions, and ``sync_mgr_long_busy`` is high from the clock after such a job
is accepted until the clock after its result is formed or it is cancelled.
The manager rejects a second long SYNC as ``BUSY`` while it is high.

Prompt scaling
~~~~~~~~~~~~~~

Each prompt of the job's channel and task is scaled to 16 bits with a fixed
shift and saturation::

  p = clamp(prompt_i >>> 8, -32768, 32767)

The shift is the same for every job. We chose it from the correlator's prompt
range at one code period. With 4-bit samples at a noise level of about 4
levels RMS and the ±16 carrier table, the prompt noise of a 1 ms period
(40,920 samples) is 16 × 4 × √40,920 ≈ 12,900, which is about 50 after the
shift. With 2-bit samples at about 2 levels RMS it is about 25. A strong
signal of 50 dB-Hz over a 10 ms L1C period gives a prompt of about
1.4 × 10\ :sup:`6`, which is about 5,400 after the shift, so it stays far
from saturation. Only a prompt above 2\ :sup:`23` in magnitude saturates,
which no real GNSS signal reaches within one code period of up to 25 ms.

The shift rounds down. The half-LSB bias per prompt is about 1 % of the
noise and does not change which delay wins in practice.

Accumulation
~~~~~~~~~~~~

The first prompt of the job is epoch count 0. The prompt with epoch count
*n* (0 to K × Ns - 1) goes into entry *j* = *n* mod Ns, with *j* counting up
and returning to 0 at Ns. Entries are s19::

  A[j] = p(n)              for n < Ns
  A[j] = A[j] + p(n)       for n ≥ Ns

so no clearing pass is needed and K ≤ 7 scaled prompts always fit
(7 × 32,768 < 2\ :sup:`18`). The job's last prompt is count K × Ns - 1.
Prompts of other channels, of channels without a job and of other tasks are
ignored, and a job whose channel changes task waits until it is cancelled.

Entry *j* of a job is pool word *c* × 128 + *j* for Ns up to 128 and
``NUM_CHANNELS`` × 128 + *j* for longer codes. The pool is one ppy_ram_1p of
(``NUM_CHANNELS`` + 16) × 128 words of 19 bits. The unit holds up to
``NUM_CHANNELS`` prompts in a FIFO in front of the pool and gives them
priority over the correlation, so no prompt is lost at the specified rate of
at most ``NUM_CHANNELS`` prompts per 10,240 clocks. A first-period prompt takes
one pool clock and a later one two, with one free clock between them.

Correlation
~~~~~~~~~~~

When every pool write of a job's prompts has landed the channel is queued
for correlation. The engine serves queued channels one at a time. It looks at
one channel a clock in round-robin order of channel number, so a queued job
waits at most ``NUM_CHANNELS`` clocks once the engine is free. It computes, with s[i] = 1 - 2 × bit *i* of the
secondary code,

  R(δ) = Σ\ :sub:`j=0..Ns-1` A[j] · s[(j + δ) mod Ns]      for δ = 0 to Ns - 1

as an exact s30 value (|R| ≤ 1,800 × 7 × 32,768 < 2\ :sup:`29`). Bit *i* of the
code is bit *i* mod 64 of secondary word 2 × slot + *i* / 64, so a long code
runs on through the following slots.

The engine works in passes of 16 delays, δ = 16\ *m* to 16\ *m* + 15, with
⌈Ns / 16⌉ passes. A pass reads the code bits one a clock into a 16-bit
window (16 clocks) and then reads A[0] to A[Ns - 1], one entry and one code
bit a clock, while 16 accumulators add or subtract the entry. The code bits
form one continuous circular stream over the whole job. They are read from
the code memory in 64-bit words, at most four ahead, and the responses must
come back in request order. A job therefore
needs ⌈Ns / 16⌉ × (Ns + 16) pool and code clocks, for example 205,208 for
Ns = 1,800 and 72 for Ns = 20. Clocks that the accumulation takes from the
pool, and clocks spent waiting for code words, add to this.

Delays of the last pass at or above Ns are ignored.

Peak pick
~~~~~~~~~

The engine visits the delays in increasing order and keeps the largest
magnitude, its delay and sign, and the second-largest magnitude. With *m*
the magnitude of the next delay δ:

* if *m* > peak, then second = peak, peak = *m*, delay = δ and polarity = 1
  when R(δ) < 0
* otherwise, if *m* > second, then second = *m*

Peak and second start at 0 and the delay and polarity at 0. A tie therefore
keeps the lowest delay, and a tie for the largest magnitude makes the second
peak equal to the peak. For example, with Ns = 20 and R(0) = 140,
R(19) = -140 and every other |R| below 140, the result is delay 0, polarity 0,
peak 140 and second 140.

The delay means that the prompt of epoch count *n* carried secondary bit
(*n* + delay) mod Ns, with the sign of the polarity. The first prompt of the
job was therefore taken at secondary index = delay.

Results
~~~~~~~

A finished job gives one ``sync_result_t`` to the channel manager and one
SYNC record to the host, each with its own valid and ready. The engine may
start the next job while they wait, and holds its next result until both are
taken. A result that is already presented is not withdrawn by a later
cancel, and the manager drops it by its task number.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``channel``, ``task_id``
     - the job's
   * - ``delay``
     - delay of the largest |R|, 0 to Ns - 1
   * - ``polarity``
     - 1 when R at that delay is negative
   * - ``peak``
     - largest |R|, u30 in 32 bits
   * - ``second_peak``
     - second-largest |R| over all other delays, u30 in 32 bits

The SYNC record (type 0x08) carries the channel, generation 0 and flags 0.
The sync unit does not know the channel's generation, and the manager matches
results by task number. The sequence number is filled in by the host.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 1
     - 47:0
     - sample time of the epoch of the job's first prompt
   * - 2
     - 10:0
     - delay
   * - 2
     - 16
     - polarity
   * - 2
     - 31:24
     - task number
   * - 3
     - 31:0
     - peak
   * - 4
     - 31:0
     - second peak

Other payload bits are 0.

Resets
~~~~~~

A core reset ends every job without a result, empties the prompt FIFO and the
queue, and drops responses of code reads that were outstanding. The pool is
not cleared, because every job writes each entry before it reads it.

Acquisition rate
~~~~~~~~~~~~~~~~

The requirement compares the correct-acquisition rate of the unit with a
NumPy double-precision model of the same method on identical noise. The
stimulus is at the prompt level. The prompt of period *k* is

  x(k) = a · d · s[(k + δ\ :sub:`0`) mod Ns] + w(k),   prompt_i = round(12,946 · x(k))

with *w* unit-variance Gaussian noise from NumPy (seed fixed per point),
d = ±1 and δ\ :sub:`0` drawn per trial, and a = √(2 · C/N0 · T) at
T = 1 ms, which is the in-phase prompt SNR of an ideally tracked carrier. The
factor 12,946 = 16 × 4 × √40,920 is the prompt noise of a 1 ms period of
4-bit samples at 4 levels RMS, as above. Secondary codes are random, one per
trial. A trial is correct when both the delay and the polarity are right. The
model runs the same fold, correlation and tie rule on x in double precision.
``make sync-rate`` runs every point of the requirement (15, 20 and 25 dB-Hz, K
from 1 to 6, 1,000 trials each for Ns of 20, 25 and 100 and 100 trials for
1,800) and fails when a point differs by more than 0.02.

In the last run of ``make sync-rate`` all 72 points were within the limit.
The largest difference was 0.005 (15 dB-Hz, K = 3, Ns = 25, model 0.435 and
RTL 0.430), and the run took about 14 minutes on two cores.
