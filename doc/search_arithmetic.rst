Search
======

The search finds a signal in a snapshot of 2-bit samples by testing every
code phase at every Doppler bin. It captures the snapshot once, then replays
it at one sample per core clock, one pass per Doppler bin and group of code
phases. Each of the ``NUM_LANES`` lanes correlates the replayed samples with
the replica at its own code phase. A short post-pass phase then resolves the
fold ambiguity and refines the Doppler of each peak found. This section
defines every value the search reports, exactly enough for a bit-exact
model.

Commands
--------

ACQ fields are listed in the ACQ table of the Commands section. In this
section *s* is spc (1, 2 or 4), *L* is fold (1, 2 or 4), len is the code
length, *n*\ :sub:`inp` the descriptor's input samples per chip and
``NL`` is ``NUM_LANES``. The derived values are:

.. list-table::
   :header-rows: 1

   * - Value
     - Definition
   * - decimation *D*
     - *n*\ :sub:`inp` / *s*
   * - coherent samples *T*
     - tcoh × len × *s*
   * - snapshot samples *N*
     - *T* × nnc
   * - folded phases *P*\ :sub:`f`
     - len × *s* / *L*
   * - first phase *p*\ :sub:`0`, phases searched *N*\ :sub:`p`
     - window start × *s* and window length × *s* with the window enabled, else 0 and *P*\ :sub:`f`
   * - lanes per pass *W*\ :sub:`p`
     - ``NL`` / 2 in sideband mode, else ``NL``
   * - groups per bin *G*\ :sub:`b`
     - ceil(*N*\ :sub:`p` / *W*\ :sub:`p`)

The search checks an ACQ when it arrives, in this order, and the first check
that fails gives the acknowledgment status. A rejected ACQ changes no state.

.. list-table::
   :header-rows: 1

   * - Check
     - Status
   * - *n*\ :sub:`inp` is not 0 and is a multiple of *s*
     - ``BAD_DESCRIPTOR``
   * - len is 1 to 16,383 and slot × 2,048 + len is at most 524,288
     - ``BAD_CODE``
   * - spc and fold codes are not 3, *L* divides len, bins and nnc are not 0, sideband mode has *s* = 4, an enabled window has a start below len and a length of 1 to len / *L*
     - ``BAD_SEARCH``
   * - tcoh is not 0 and *T* is at least ``NL`` + 64
     - ``BAD_TCOH``
   * - *N* is at most 262,144
     - ``BAD_SEARCH``
   * - the queue has a free entry
     - ``BUSY``

An accepted ACQ waits in a queue of four and is not acknowledged yet. The
search acknowledges it when its outcome is known, so every ACQ gets exactly
one acknowledgment:

* ``OK`` when its capture ends normally, or when it starts with reuse set and the snapshot is valid with the same *D* and *N*.
* ``BAD_STATE`` when it starts with reuse set and the snapshot does not match.
* ``CAPTURE_ERROR`` when the snapshot writer aborts its capture (front-end reset or sample gap).
* ``ABORTED`` when an ABORT arrives while it is queued or capturing.

The acknowledgment of an ACQ carries its tag in the detail field. An ACQ
acknowledged ``OK`` always produces exactly one REC_ACQ record. ABORT is
never queued and is acknowledged ``OK``. In its own clock it stops the
running capture or passes. Its acknowledgments come in this order: the ABORT
itself, the queued ACQs in queue order, then an ACQ that was starting or
capturing, each of these ``ABORTED``. A search stopped by ABORT after its ``OK``
writes its REC_ACQ with the truncated flag and no valid peak.

Capture and the snapshot
------------------------

Unless the ACQ reuses the snapshot, the search requests a capture of *N*
samples with decimation *D*, the descriptor's IF word and the host snapshot
threshold. The snapshot is invalid from the request until the capture ends
normally. Snapshot word *w* holds samples 16\ *w* to 16\ *w* + 15 in the
layout of the Snapshot writer section, and the level of a code is
(1 - 2 × sign)(1 + 2 × magnitude), so I and Q take the values -3, -1, 1, 3.

A sample gap reported by the ingress (``ingress_search_gap``) makes the
snapshot and every result in the result table invalid. A search that is
in its passes ends at once and writes its REC_ACQ with the truncated and gap
flags and no valid peak, because its time base would miss the lost samples.

Carrier wipe
------------

Doppler words are signed carrier cycles per input sample × 2\ :sup:`32`. Bin
*b* (0 to bins - 1) has the Doppler word dop\ :sub:`b` = first + *b* × step
and the carrier word per snapshot sample

  *F*\ :sub:`b` = *D* × dop\ :sub:`b` (mod 2\ :sup:`32`)

Every pass runs a 32-bit phase per lane segment that starts at 0 with
snapshot sample 0 and adds the segment's carrier word once per sample. With
*i* = phase[31:27] and the cos/sin table of the Per-sample arithmetic section,
sample *k* of levels *I*, *Q* is wiped to

  wI = *I* · cos[*i*] + *Q* · sin[*i*], wQ = *Q* · cos[*i*] - *I* · sin[*i*]

so \|wI\| and \|wQ\| are at most 66.

Replica
-------

The replica is a sequence *r*\ [*j*] over the replica index *j*. A replica
stream has a start phase Φ\ :sub:`0` (chip and 32-bit fraction) and a rate
*R* in chips per snapshot sample × 2\ :sup:`32`:

  *R* = 2\ :sup:`32` / *s* + *D* × ((dop × ratio) >>> 32)

with dop signed, the descriptor ratio unsigned and an arithmetic shift. The
phase Φ\ :sub:`j` = Φ\ :sub:`0` + *j* × *R* is kept as a chip index below len
and a 32-bit fraction, so the chip wraps to 0 at len. Its sub-stream *m*
(0 to *L* - 1) uses the chip (chip(Φ\ :sub:`j`) + *m* × len / *L*) mod len.
With code bits *c* (chip value 1 - 2\ *c*), the replica value is

  *r*\ [*j*] = σ\ :sub:`j` × Σ\ :sub:`m` (1 - 2 × code[chip\ :sub:`m`])

which lies in [-*L*, *L*]. The subcarrier sign σ\ :sub:`j` is -1 when the
descriptor is BOC(1,1) or TMBOC, the pass is not a sideband pass and fraction
bit 31 of Φ\ :sub:`j` is set, and +1 otherwise. TMBOC is searched with the
BOC(1,1) replica.

Lane *l* correlates snapshot sample *k* with *r*\ [*k* + *l*] of its stream,
so lane *l* tests the code phase Φ\ :sub:`l` at sample 0.

Main passes
-----------

The main passes run bin by bin, and within a bin group *g* = 0 to
*G*\ :sub:`b` - 1. The first group of every bin starts its stream at chip
*p*\ :sub:`0` / *s* with fraction 0 and rate *R*\ :sub:`b` (the rate of
dop\ :sub:`b`). Group *g* + 1 continues the stream of group *g*, so its lane
*l* has replica index *g* × *W*\ :sub:`p` + *l*.

Lane *l* of group *g* holds the folded phase
(*p*\ :sub:`0` + *g* × *W*\ :sub:`p` + *l*) mod *P*\ :sub:`f` and is a cell
when *g* × *W*\ :sub:`p` + *l* < *N*\ :sub:`p`.

In sideband mode the lanes split into halves. Lanes *l* and *l* + ``NL`` / 2
test the same phase with the same replica (σ = +1), the lower half wiped at
*F*\ :sub:`b` + *F*\ :sub:`sc` and the upper half at *F*\ :sub:`b` -
*F*\ :sub:`sc`, where *F*\ :sub:`sc` = *D* × subcarrier word.

Lane sums and power
-------------------

Each lane adds *r* × wI and *r* × wQ to 28-bit coherent sums *C*\ :sub:`I`,
*C*\ :sub:`Q`, which cannot overflow. After every *T* samples of a pass the
sums are captured and restarted. With *c* the bit length of *T* and
*K* = max(0, floor(*c* / 2) - 1), the power of a captured interval is

  *a* = sat16(*C*\ :sub:`I` >>> *K*), *b* = sat16(*C*\ :sub:`Q` >>> *K*)

  *P* = (*a*\ :sup:`2` + *b*\ :sup:`2`) >> 7

where sat16 limits to -32,768 to 32,767 and >>> is an arithmetic shift. The
noncoherent sum *S* of a lane is the sum of *P* over the nnc intervals of the
pass, limited to 2\ :sup:`32` - 1. The cell value is *S*, or in sideband mode
the sum of the two halves' *S*, limited to 2\ :sup:`32` - 1.

Peak list
---------

Cells are scanned in lane order, bin by bin and group by group. A cell is a
local maximum when its value is greater than the value of the cell before it
and at least the value of the cell after it, where a missing neighbour (first
or last cell of a pass) always passes. Every cell value of a main pass adds
to the noise sum (40 bits, limited) and counts one cell.

The list holds up to four peaks in slots 0 to 3. A held peak is near a
candidate when their bins differ by at most 1 and their folded phases differ
by at most *s*, counted cyclically modulo *P*\ :sub:`f`. Each local maximum
is handled in order:

1. When a held peak is near, the candidate replaces the lowest-numbered near
   peak if its value is greater, and is dropped otherwise.
2. Otherwise it fills the lowest empty slot.
3. Otherwise it replaces the peak of the smallest value (the highest slot
   among equal values) if its value is greater, and is dropped otherwise.

After the last main pass the peaks are sorted by value, largest first, with
the lower slot first among equal values. Peak *i* below means the *i*-th peak
in this order. Each peak keeps its bin, folded phase, value and the phase
Φ of its lane.

Post-passes
-----------

Every valid peak gets a resolved phase and a refined Doppler. The post-passes
use the descriptor's replica (σ as for a main pass) and never sideband wipe.

Unfolding, fold *L* > 1. One pass per valid peak, in peak order, at its bin
(carrier *F*\ :sub:`b`, rate *R*\ :sub:`b`). The lanes form *L* chains of
*E* = ``NL`` / *L* lanes. Chain *m* has an unfolded stream (sub-stream 0
only) whose start phase is Φ + *m* × len / *L* chips - (*E* / 2) × *R*
(mod len), and lane *e* of the chain holds the resolved phase
(folded phase + *m* × *P*\ :sub:`f` - *E* / 2 + *e*) mod (len × *s*). The
lane of largest *S* over the pass (the lowest lane among equal values) gives
the resolved phase and its lane phase Φ\ :sub:`r`. With *L* = 1 the resolved
phase is the folded phase and Φ\ :sub:`r` = Φ.

Refinement. One pass for all valid peaks. The lanes form 16 groups of
*E* = ``NL`` / 16. Group 4\ *i* + *q* serves peak *i* at the offset
*o*\ :sub:`q` = -3, -1, 1, 3 for *q* = 0 to 3. Its stream starts at
Φ\ :sub:`r` - (*E* / 2) × *R*\ :sub:`b` (mod len) with rate *R*\ :sub:`b` of
the peak's bin, and its carrier word is
*F*\ :sub:`b` + *D* × ((*o*\ :sub:`q` × step) >>> 3). For each peak the
group with the largest *S* over its lanes wins (the lower *q* among equal
values), and its *o* is the refinement offset. The refined Doppler word is
dop\ :sub:`b` + ((*o* × step) >>> 3), which leaves at most an eighth of a
step of error.

Passes and cycles
-----------------

There are bins × *G*\ :sub:`b` main passes, and with *V* valid peaks there
are *V* unfolding passes when *L* > 1 and one refinement pass when *V* > 0.
Every pass takes *N* clocks and passes run back to back, so with the
capture excluded the search takes

  cycles = *N* × (bins × *G*\ :sub:`b` + post-passes) + *t*

where *t* is a fixed tail for the last power and scan. The cycle count in the
record counts core clocks from the start of the first pass to the record.

Record
------

A finished search writes one REC_ACQ record. Its header sample time is S0,
channel and generation are 0, flag 1 (truncated) is set when the search was
stopped early and flag 2 (gap) when a sample gap stopped it.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 2 + *i*
     - 15:0
     - peak *i* resolved phase, snapshot samples
   * - 2 + *i*
     - 31:16
     - peak *i* folded phase, snapshot samples
   * - 2 + *i*
     - 39:32
     - peak *i* bin
   * - 2 + *i*
     - 43:40
     - peak *i* refinement offset *o*, signed eighths of a step (0 when not valid)
   * - 2 + *i*
     - 44
     - peak *i* valid
   * - 2 + *i*
     - 63:48
     - peak *i* value as mantissa 10:0 and exponent 15:11, value ≈ mantissa × 2\ :sup:`exponent`
   * - 6
     - 39:0
     - noise sum
   * - 6
     - 63:40
     - cell count
   * - 7
     - 15:0
     - ACQ tag
   * - 7
     - 33:16
     - pass count, main and post-passes
   * - 7
     - 63:34
     - cycle count >> 6

The value field takes *e* = max(0, bit length of *S* - 11) and the mantissa
*S* >> *e*, so it keeps 11 significant bits of a 32-bit value.

Result table and handoff
------------------------

A REC_ACQ without the truncated flag enters a table of the last four
results, replacing the oldest, and is found there by tag (the newest entry
wins a duplicate tag). A core reset, a sample gap and an ABORT after the
acknowledgment leave no result. For peak *i* of an entry the channel manager
reads:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - reference sample time
     - S0
   * - code slot, len, descriptor
     - as in the ACQ
   * - code phase at S0, chip and 32-bit fraction
     - Φ\ :sub:`r` - ((*R*\ :sub:`in` × (*D* - 1)) >> 1) (mod len), with *R*\ :sub:`in` = chip rate word + ((dop × ratio) >>> 32) at the refined dop
   * - Doppler word
     - the refined Doppler word

The correction moves the phase from the centre of the first snapshot
sample, which sums input samples S0 to S0 + *D* - 1, to S0. A lookup of a
missing tag or an invalid peak returns not found.
