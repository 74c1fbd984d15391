Popayan-BB microarchitecture
============================

Popayan-BB is built around one fixed schedule. The front end delivers a
sample once in ten core clocks, the ingress cuts the samples into blocks of
1,024, and every block gives each tracking channel one slot of 136 clocks in
a time-multiplexed correlator. Nothing the firmware does changes that
schedule, so one channel can be started, reconfigured or stopped while the
others accumulate bit for bit as before. The loops, the secondary sync and
the host work on the outputs of the correlator within deadlines that the
schedule sets. The search is the one unit outside the schedule. It replays
a captured snapshot at one sample a clock, shares only the code memory with
tracking, and hands its results to the channel manager through a table that
TRK reads.

What each port and register does is in the interface specification, and
this document does not repeat it. Here we explain how the RTL is built, how
the units talk to each other and which numbers hold the design together.
Each figure below is either read from the RTL (a parameter, a stage count
or a sum of them) or measured by a make target, and the text says which.

Every unit is in ``rtl/ppy_src.f`` and instantiated in ``ppy_top``, where
``make lint`` and ``make elab`` see it, and no unit port is tied off at the
top level. Each unit also has a testbench of its own, and the table
names its targets. ``make test`` runs the unit tests, the eight PLL
variance points (``make pll-variance-main`` and the two points of the known
issues on their own) and ``make search-targets``, while ``make sync-rate``
is run on its own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Top module
     - Unit test targets
   * - Ingress
     - ``ppy_ingress``
     - ``make test-ingress``
   * - Code memory
     - ``ppy_code_mem``
     - ``make test-code-mem``
   * - Search
     - ``ppy_search``
     - ``make test-search``, and ``make search-targets`` for the search targets
   * - Correlator
     - ``ppy_correlator``
     - ``make test-correlator``
   * - Loops
     - ``ppy_loops``
     - ``make test-loops``, and ``make pll-variance`` for the PLL target
   * - Secondary sync
     - ``ppy_sec_sync``
     - ``make test-sec-sync``, and ``make sync-rate`` for the acquisition-rate target
   * - Channel manager
     - ``ppy_chan_mgr``
     - ``make test-chan-mgr``
   * - Host
     - ``ppy_host``
     - ``make test-host``

Clocks and resets
-----------------

There are two clocks. ``fe_clk`` (40.92 MHz) only clocks the write side of
the sample FIFO in ``ppy_ingress_fifo``. Everything else runs on
``core_clk`` (409.2 MHz), including both AXI ports. The only data crossing
is the FIFO, whose Gray-coded pointers pass through ``ppy_sync_cell`` (two
flops). Single-bit crossings also use ``ppy_sync_cell``, and no other
signal crosses. The FIFO storage itself is read on ``core_clk`` with no
synchronizer, which is safe only while a word settles at the read register
within the two clocks that the write pointer takes to cross and the pointer
bits arrive with less than a period of skew. The SDC bounds those three
paths to one period of the receiving clock (see the synthesis README).

Both resets are asserted asynchronously, and the SoC releases each one
synchronously to the clock of its domain (``core_rst_n`` is also the ARESETn
of both AXI ports). Inside the block each reset is carried into the other
domain through ``ppy_reset_sync`` (two flops). Each side of the FIFO clears
its pointer when either reset is asserted. The write side uses ``fe_rst_n``
and the core reset synchronized to ``fe_clk``, and the read side uses
``core_rst_n`` and the front-end reset synchronized to ``core_clk``. This
keeps a reset of one domain from leaving stale entries for the other.

What happens when one domain is reset alone:

* Front-end reset. The FIFO write side is cleared. The core sees the
  reset through a synchronizer (``core_fe_reset``) and reads nothing from
  the FIFO until that has cleared after the release. The block logic
  throws away the partial block, keeps the block number and buffer, and
  marks the refilled block as a gap block. A running snapshot capture is
  aborted.
* Core reset. The control flops of the core return to their reset values.
  The front end sees the core reset through a synchronizer and drops
  samples until it clears. Samples in the two ``fe_clk`` cycles before the
  synchronizer output rises are lost without a gap mark, which does no harm
  because they come before sample time 0.

No port accepts a transfer while the logic behind it is in reset. The
host, the code memory, the channel manager and the sync also keep their
ready signals low in the first clock after the reset, using a flop that
rises one clock after ``core_rst_n`` (``alive_q``, ``ports_open_q``,
``core_ready`` and ``job_ready_q``). An access in that first clock is
therefore held and answered from the second clock on. The loops take dumps
from the first clock, which is safe because no dump can exist that early.
The search takes a command or a handoff lookup already in the first clock,
as the Lane clock and reset section of the specification requires.

Control state always has a reset. Datapath registers mostly have none,
because they are only used under a valid bit that is reset. The testbenches
start from random initial values (``--x-initial unique`` and
``+verilator+rand+reset+2``) to show that nothing depends on them.

The block schedule
------------------

A block is 1,024 samples, which is 25 us or 10,240 core clocks at the
nominal rates. The ingress fills one block buffer while the correlator
reads the other. The correlator therefore has one block period to finish
with a buffer before it is overwritten.

When the ingress announces a block (``ingress_corr_block_valid``), the
correlator schedule (``ppy_corr_schedule``) starts ``NUM_CHANNELS`` slots
back to back, channel *c* in slot *c*, whether the channel runs or not. Slot
*c* starts 2 + 136\ *c* clocks after the announcement. The work of one slot
spills 16 clocks into the next, which the pipeline is built to allow (see
Correlator). For 48 channels the last writeback is at 2 + 47 × 136 + 151 =
6,545 clocks after the announcement. This is derived from the slot constants
in ``ppy_corr_pkg`` and is the same for each block, whatever the channels
do. The budget in the requirements is 7,000 clocks
(``BLOCK_BUDGET_CLOCKS``), and the correlator checker fails any block that
runs longer. The rest of the block period is idle for the correlator.

For example, with 48 channels channel 12 owns clocks 1,634 to 1,769 after
each block announcement. Its context is read at clock 1,634, a swap for it
is decided at clock 1,648, and its state is written back at clock 1,785,
inside channel 13's slot.

The rest of the core hangs its deadlines on this schedule:

* A dump of channel *c* in block *b* leaves the correlator inside slot *c*.
  Its NCO update must reach the channel manager before the correlator reads
  channel *c* for block *b* + 1, which is at least 10,240 - 151 = 10,089
  clocks later at the nominal rate. The loops checker holds each dump to 10,000
  clocks from arrival to finish, and the channel manager checker fails an
  update that lands too late.
* The channel manager may not write the settings, NCO words, start or
  latch fields of a channel while its slot holds them (slot time 0 to
  15). Writes for that channel wait, and all others proceed.
* LATCH and TRK refer to block numbers. A LATCH decoded while block *n* is
  the newest announced block applies to block *n* + 1 (or *n* + 2 when
  block *n* + 1 is announced in the same clock). A TRK decoded then starts
  at block *n* + 2, which leaves the TRK arithmetic and the start stage at
  least a whole block to finish.

Ingress
-------

The ingress (``ppy_ingress``) has three parts: the sample FIFO, the block
buffers and the snapshot writer.

Sample FIFO
~~~~~~~~~~~

``ppy_ingress_fifo`` is an 8-entry flop FIFO (``FIFO_DEPTH``) with 4-bit
Gray pointers. There is no backpressure to the front end. A sample that
finds the FIFO full, or the core in reset, is dropped, and the next sample
that is written carries the gap bit. The core side reads whenever the FIFO
is not empty, one sample a clock. At ten core clocks a sample the FIFO is
almost always close to empty. The unit test also runs the front-end clock 1%
fast and 1% slow against the core clock and checks each block.

Block buffers
~~~~~~~~~~~~~

``ppy_ingress_blocks`` converts each sample to a 4-bit sign-magnitude pair
(a 2-bit code *s*, *m* becomes *s*, 0, 0, *m*, the same level), numbers it
with the 48-bit sample time {block index, sample index} and packs eight
samples into a 64-bit word. Sample *n* of a word sits in bits 8\ *n* + 7 to
8\ *n*, with I in the low nibble. Each eighth sample writes the word into
the buffer being filled.

There are two buffers, each a ``ppy_ram_1r1w`` of 128 × 64. The write of
word 127 completes a block, and one clock later the ingress raises
``ingress_corr_block_valid`` for one clock with the block index, the buffer
number and the gap flag. Filling then moves to the other buffer. A
front-end reset clears the sample index, and the same block number is
refilled into the same buffer and marked as a gap block.

Snapshot writer
~~~~~~~~~~~~~~~

``ppy_snapshot_writer`` serves the search. Its state machine has four
states: ``IDLE``, ``ARMED`` (a capture was requested), ``RUN`` and
``DRAIN`` (the last samples leave the pipeline). A capture starts at the
first block start after the request, and that sample time is reported as
S0. The pipeline takes one input sample a clock in four stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - sample levels, IF NCO phase (phase 0 at S0) and cos/sin table lookup
   * - 2
     - carrier wipe, two small products and one add per component
   * - 3
     - integrate and dump over D samples (a decimation of 0 sums 64)
   * - 4
     - requantize each sum against the threshold and pack 16 codes a word

A front-end reset or a sample gap during ``RUN`` ends the capture with
``ingress_search_capture_aborted``. An abort from the search stops the
capture without that pulse, because the search already knows. The last word
is padded with zero codes, and ``ingress_search_capture_done`` follows once
the pipeline is empty.

Checks
~~~~~~

``ppy_ingress_checker`` holds that the block valid is a one-clock pulse, the
block index steps by one and the buffer alternates between announcements,
and the correlator only reads the buffer announced last. For captures it
holds that a capture starts only after a request, snapshot words come only
inside a capture, a capture ends once (done or aborted), done comes after
ceil(samples / 16) words, the capture settings stay stable during a
capture, and the start, done and abort strobes last one clock.
``ppy_ingress_fifo_checker`` holds that the FIFO is not written when full or
read when empty, its occupancy stays within 8, and each pointer and
synchronized pointer changes by at most one bit a clock.

``make test-ingress`` runs nine cases on two seeds (blocks at the nominal
clock ratio and at 1% either side, captures, front-end reset mid-block and
mid-capture, core reset in mid-traffic with a read in the first clock after
it, 2-bit samples, and a search abort). Both seeds pass with 39 blocks
checked.

Code memory
-----------

The code memory (``ppy_code_mem``) holds the code tables and turns the
per-sample code positions from the correlator into replica bits. It has no code
generators. Firmware loads the tables through the host.

Tables
~~~~~~

The primary table is a ``ppy_ram_1p`` of 8,192 × 64 (512 kbit) and the
secondary table a ``ppy_ram_1p`` of 1,536 × 64 (96 kbit). Both are one-port,
so all clients go through a fixed-priority arbiter (``ppy_code_arbiter``)
per table:

.. list-table::
   :header-rows: 1

   * - Priority
     - Primary table
     - Secondary table
   * - 1
     - search reads, when offered
     - sync reads, when offered
   * - 2
     - correlator streamers, the set being primed first
     - correlator streamers, the set being primed first
   * - 3
     - host writes
     - host writes

The read ports' ready signals are registers, so neither the search nor the
sync sees logic of the code memory in its handshake. A read port is offered
its table (ready high) in the clock after one in which the correlator made
no request on that table, and a read taken in that clock goes ahead of the
correlator. A streamer request therefore waits one clock at most, at the
start of a run of requests. The primed set goes ahead of the running set
because its deadline is the slot start. It needs three words in the 9
clocks from its prime, and the running set always has at least 15 clocks
left for its next word, so the one-clock wait costs neither set its
deadline. Secondary words at or above 1,536 are not accessed. A host
write there is dropped, and a sync read there returns zero.

Streamers
~~~~~~~~~

There are two streamer sets. Each set has a primary streamer with eight
lookups (one per sample of a group) and a secondary streamer with two (the
secondary index before the group's code epoch and the one from it on). A
prime (``corr_code_prime_valid``) loads the idle set with the next slot's
code slot, chip and secondary index, and the group marked as a slot start
switches the active set. A prime in the same clock as a slot start already
goes to the set that the start leaves idle.

A streamer (``ppy_code_streamer``) holds three 64-bit words: the current
word, the next word and the first word of the code (the head). The head
stays for the whole slot, so a wrap back to chip 0 always hits without the
streamer knowing the code length. This is how a wrap inside a group of eight
costs nothing. Each group moves the current word to the word of the last
position in the group and asks for the word after it. A group advances by at
most four chips (the code rate is below half a chip a sample), which gives
the next word at least 15 groups to arrive.

For example, an L5 code of 10,230 chips starts at word slot × 32. At four
samples a chip a group may hold chips 10,229, 10,229, 10,229, 0, 0, 0,
0, 1. The first three come from the current word (word 159 of the code) and
the rest from the head word. The wrap mask of the group marks samples 3 to
7, and sample 3 is the code epoch.

Replica
~~~~~~~

A group is looked up in the clock it arrives, and its replica leaves
``CODE_LATENCY`` = 3 clocks later, with no stall. ``ppy_code_replica`` forms
the subcarrier and secondary terms in its first stage, combines them with
the chip in the second and registers the result onto the port. BOC(1,1)
takes its sign from bit 31 of the fraction. For TMBOC the 33-bit mask from
the host, indexed by each sample's mask index, selects the BOC(6,1) sign,
which is bit 8 of 12 × frac[31:24] and is built as bit 6 of 3 × frac[31:24]
(one add) to avoid a multiplier.

The secondary wipe and polarity can change at a code epoch inside a group,
when a swap of the channel lands there. Each group therefore carries the
wipe and polarity in force after its epoch, and each streamer set keeps the
setting of its previous group, which the prime starts at the slot's active
setting. Samples before the epoch use the kept setting and samples from the
epoch on use the group's own, each with its own secondary index.

Checks
~~~~~~

``ppy_code_mem_checker`` holds that the replica valid follows each group by
``CODE_LATENCY`` clocks, each table grants at most one client and
only one that asked, a correlator request is granted at once on either table,
a slot start comes at least ``PRIME_LEAD_CLOCKS`` (8) clocks after its
prime, no group comes before the first prime, the chip of a prime lies inside
the code and its secondary index and code inside the secondary table, sync
read data comes one clock after the accept, no port is ready in reset, and
a host write is only taken when offered. ``ppy_code_streamer_checker`` holds
that each used lookup finds a valid word, the window only moves to a word
already fetched, and a fetch request waits fewer than 4 clocks.

``make test-code-mem`` runs 13 cases on two seeds (long and short codes,
wraps at every sample position, secondary word crossings, back-to-back
slots at the minimum lead, background host writes, secondary restart and
wipe swaps inside a group, a TMBOC mask change and a core reset in
mid-traffic). All cases pass on both seeds. The longest wait of a host
write was 7 and 8 clocks on the two seeds.

Correlator
----------

The correlator (``ppy_correlator``) runs the slot schedule and holds the
accumulation state of all channels between blocks. Only one channel is in the
datapath at a time, and its state comes from the context RAM at the start of
its slot and goes back at the end.

Context
~~~~~~~

The context of a channel (``corr_ctx_t``) is 611 bits: the five complex
32-bit sums, the prompt I of the running code period (for the sync), the
last 31 replica bits, the NCO words of the previous block, the generation
and task number, the period count and interval flags, the code state (chip,
fraction, mask index, secondary index, epoch at the block's first sample)
and the carrier phase and cycle count. It lives in a ``ppy_ram_1r1w`` of
``NUM_CHANNELS`` words and is written at slot time 151. It is read twice.
The setup reads it at slot time 1 and uses the word straight from the RAM at
its load, and the accumulators read it again at slot time 19 for the sums
and the period prompt. The sums therefore never pass through the setup and
datapath registers. Because the write of slot *c* falls inside slot *c* + 1,
a read and a write always address different channels.

Slot timeline
~~~~~~~~~~~~~

Slot time counts clocks from the context read of the slot. The constants are in
``ppy_corr_pkg``.

.. list-table::
   :header-rows: 1

   * - Slot time
     - What happens
   * - 0
     - manager slot read (``corr_mgr_slot_read``), busy window opens
   * - 1
     - slot struct captured, context read
   * - 2
     - start and run decision, setup register loaded from the context word, LATCH record formed
   * - 3
     - code prime to the code memory, pending swap armed, epoch scout starts
   * - 4 to 13
     - scout bisection, one step a clock
   * - 6 to 8
     - code NCO steps formed
   * - 9
     - code NCO loaded
   * - 12 to 143
     - 132 code groups to the code memory
   * - 12 to 14
     - carrier NCO steps formed
   * - 14
     - swap confirmed by the scout, replica window loaded from the saved history
   * - 15
     - swap report to the manager, first replica group back, last busy clock
   * - 18
     - carrier NCO loaded and buffer reads enabled (words 0 to 127 in clocks 19 to 146)
   * - 19
     - datapath parameters held for the rest of the slot, context read for the sums
   * - 20
     - accumulators loaded
   * - 23 to 150
     - groups 0 to 127 accumulated, dumps and sync prompts sent
   * - 136
     - next slot starts
   * - 151
     - context writeback (slot time 15 of the next slot)

The overlap is safe because the next slot only uses the setup stage, the
idle streamer set and the code NCO before its clock 18, and this slot has
finished with the code NCO (last group out at 143) and the carrier NCO
(last group at 146) by then. The NCOs read their steps from the setup
register for the whole slot, so the next slot forms its code steps only
after this slot's code NCO has taken its last base step (slot time 141,
which is 5 of the next slot) and its carrier steps after the last cycle
count update (slot time 147, which is 11 of the next slot).

Setup and the epoch scout
~~~~~~~~~~~~~~~~~~~~~~~~~

``ppy_corr_setup`` reads the slot struct from the manager and the context. A
channel whose TRK start block is this block starts from the init fields
(chip, fraction, mask index from TRK, carrier phase 0, first of task and
first of generation set), and any other running channel continues from its
context. Setup also forms the NCO steps *n* × word for *n* = 1 to 8 with
one adder for each NCO over three clocks. Steps 1, 2, 4 and 8 are shifts,
the first clock adds 3\ *f* = *f* + 2\ *f* (and 6\ *f* is its shift), and
the next two add 5\ *f* = 3\ *f* + 2\ *f* and 7\ *f* = 5\ *f* + 2\ *f*.
The NCOs need no multiplier.

A pending shadow swap must be decided before the datapath reaches the epoch,
and the manager must hear about it inside the busy window. The scout finds
the first code epoch of the block by bisection on the code NCO: the residual
starts at frac - (len - chip) × 2\ :sup:`32` and takes rate × 2\ :sup:`b`
for *b* = 9 down to 0 while it stays negative. The count of steps taken is
the last sample before the wrap. From the first sample of a block to the
last the code moves 1,023 × rate, which is just under 511.5 chips at the
highest rate (2\ :sup:`31` - 1). A channel with more than 512 whole chips
left (len - chip) therefore has no epoch in the block. At exactly 512 the
fraction decides, and the bisection finds the epoch on sample 1,023 or
none. The residual starts no lower than -2\ :sup:`41` and every trial
stays below 2\ :sup:`40`, so its 43 bits never overflow.

For example, an L5 channel at four samples a chip (rate 2\ :sup:`30`) sits
at chip 10,200 with fraction 0 at the block start. The residual starts at
-30 × 2\ :sup:`32`, the bisection ends with a count of 119 (119 × 0.25 =
29.75 chips), and the epoch is sample 120, which is group 15, position 0.

The code NCO is loaded at slot time 9, before the scout has finished, so
the swap is armed at slot time 3 from the slot struct alone. A pending
shadow is armed when its condition holds for the block's first code epoch.
A code-epoch condition always holds. A secondary-epoch condition holds when
the secondary index that this epoch would get, plus the shadow's advance,
is 0 or Ns. The advance is 0 except for the wipe that ends a SYNC, where it
is the sync result's delay (see Channel manager).

The code NCO applies an armed swap at the first wrap it steps over,
wherever in the block that falls. From that epoch sample on, the groups
carry the shadow's secondary length, wipe and polarity, and the secondary
index restarts at 0 for a SYNC restart and for every secondary-epoch swap.
The step into group 128 can wrap on sample 1,024, which belongs to the next
block, so the code NCO only swaps there when the scout has found the epoch
inside this block. The scout confirms the swap at slot time 14, and the
report goes to the manager at slot time 15 with the new generation and the
sample time of the epoch.

Code NCO
~~~~~~~~

``ppy_corr_code_nco`` moves a base code state by eight samples a clock for
132 groups (samples 0 to 1,055), four groups ahead of the data so that the
early taps find their replica. The base loop is the tightest loop in the
correlator: a 32-bit fraction add whose carry picks one of four chip
candidates (with and without the carry, with and without the wrap), all
formed from the precomputed advance minus len while the carry settles. Two
more stages expand each base into eight samples. The first forms the
fraction sums and chip advances of samples 1 to 8, and the second the chip
with wrap, the mask index and the epoch marks. The base state of group 128
(the first sample of the next block) goes to the context.

Carrier NCO
~~~~~~~~~~~

``ppy_corr_carrier_nco`` moves the base phase by 8 × freq a clock. Each
sample adds its precomputed *n* × freq to get its table index
(phase bits 31:27). The cycle count takes the carry of the base add one
clock later, and each stage holds one 32-bit add.

Datapath
~~~~~~~~

The datapath takes one group of eight samples a clock through five stages.
The buffer word of a group is fetched one clock ahead of the read stage,
because the ingress returns it from an output register two clocks after
the fetch.

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - read
     - block buffer
     - one 64-bit word of the announced buffer
   * - wipe and select
     - ``ppy_corr_wipe``, ``ppy_corr_replica``
     - wiped I and Q of each sample as a 10-bit value and a negate bit, and tap bits selected from the replica window
   * - sign
     - ``ppy_corr_mac``
     - pair sums, the plain sum of the group, and the plain sum of its leading part with and without the split sample, shared by all taps
   * - tree
     - ``ppy_corr_mac``
     - masked sums of each tap, giving its total and leading sums (13 bits)
   * - accumulate
     - ``ppy_corr_accum``
     - trailing sums, 32-bit accumulation, interval close and dump

The wipe folds the 32-entry phase into a quadrant and a position in the
octant. The cosine and sine magnitudes of a position are two entries of one
eight-entry table (16, 15, 14, 12, 10, 8, 5, 2 and the same read backwards),
the odd quadrants swap them, and the quadrant gives their signs. Each wiped
component is then a sum or difference of two small unsigned products, such
as 15 × 14 ± 3 × 10, followed by a sign. Each product is the table entry
plus up to three shifted copies of it, because the sample magnitude is odd.
The sign is not applied in the wipe. It leaves as a negate bit, which the
MAC xors into the tap bits.

The MAC uses the fact that a tap adds (1 - 2\ *e*) *x* over the group, where
*x* is the wiped value and *e* its negate bit xor the tap's replica bit. We
write this as *W* - 2\ *M*, where *W* is the plain sum of the eight values
and *M* the sum of the values whose *e* is 1. *W* is the same for all five
taps, and *M* needs no negation. A pair of samples adds one of four values
(0, either value, or their sum) to *M*, and the pair sums are shared too.

The leading part (the samples before the epoch) comes almost free from the
same sums. Each tap adds its four pair terms in order, so the running sums
after one, two and three pairs are the leading *M* of an epoch at
position 2, 4 or 6. For an odd position the pair that the epoch splits
adds its first value when that value's *e* is 1. We fold this into the
plain sum instead. The sign stage forms both the leading *W* and the
leading *W* less twice the split value, and each tap picks one of them by
its *e* of that sample. For example, with the epoch at position 5 a tap
takes its running sum after two pairs and, where *e*\ :sub:`4` is 1, the
leading *W* less 2\ *x*\ :sub:`4`. The accumulator forms the trailing part
as the total minus the leading part, which it needs only in a group with
an epoch. Every group sum
is at most 8 × 330 in magnitude (15 × (14 + 8) is the largest wiped value),
so 13 bits hold it exactly and the sums wrap at that width without error.

The registers of the wipe, the MAC and the carrier table index sit on
clocks from ``ppy_clock_gate``, enabled while any of the six datapath stage
valids from fetch to accumulate is set. At 8 channels that is about a tenth
of the block, and it saves the power of a datapath that would otherwise
load every clock. Every group that is accumulated still passes the same
registers on the same clocks, so the sums do not change.

The replica window (``ppy_corr_replica``) is nine groups (72 bits), four on
either side of the group being correlated, so every tap up to 31 samples
away is a plain bit select. A spacing picks one eight-bit slice of the
window for all samples of the group, so the old and the new spacings each
need one shifter per tap, and each sample then takes its bit from the slice
of its own spacing. Before the first replica arrives it is loaded
with the 31 replica bits that the previous block of the channel left in its
context, and after the last group the last 31 bits go back to the context.
Saving them is what lets a slot generate only 1,056 replica samples and fit
in 136 clocks (design review, DR-14). Spacings can differ per sample within
a group, because a swap applies the new spacing from the epoch sample on.

A group with a code epoch is split by the ``after_epoch`` mask. If the epoch
is at position 5, samples 0 to 4 are the leading part, which closes the code
period, and samples 5 to 7 the trailing part, which starts the next. The
accumulator closes the interval when the period ends it, when a swap lands
on the epoch (a truncated dump if the period count is short), or at the
first epoch of a channel, which only opens an interval. A dump is the
running sums plus the leading part. The sums then restart with the trailing
part. One 32-bit adder per sum serves both cases. A closing group adds its
leading part, which gives the dump, and any other group adds its total. A
dump at sample 0 of a block carries the NCO words of the previous block,
because its last sample used them.

Each epoch after the first also sends the prompt I of the period just
ended to the sync (``corr_sync_prompt``), with the channel's task number and
the generation of that period, for every running channel. The sync picks
out the prompts of its jobs.

Dumps go out through a one-entry register with valid and ready. The loops
always have room in normal operation, and a dump that finds the previous one
still waiting would be lost, which the checker reports. LATCH records go to
the host the same way.

The schedule also reports the clock count of each block, from the announcement
to the last writeback, on ``corr_host_block_clocks``. The host shows the
last and the largest count in ``BLOCK_CLOCKS``, where firmware can read the
load of a running block.

Checks
~~~~~~

``ppy_correlator_checker`` holds the schedule and the handshakes:

.. list-table::
   :header-rows: 1

   * - Property
     - Holds that
   * - ``a_slot_length``, ``a_slot_order``, ``a_slot_missing``
     - slots are 136 clocks apart, in channel order, with none missing
   * - ``a_block_before_read``
     - the manager hears of a block one clock before the first slot read
   * - ``a_block_budget``, ``a_block_report``
     - no block runs 7,000 clocks or more
   * - ``a_block_overrun``
     - no block arrives while the previous one is still running
   * - ``a_read_is_busy``, ``a_swap_is_busy``
     - the slot read and the swap report fall inside the channel's busy window
   * - ``a_prime_lead``, ``a_replica_latency``
     - a slot's first group follows its prime by 9 clocks, and the replica follows each group by ``CODE_LATENCY``
   * - ``a_one_epoch_per_group``
     - a group holds at most one code epoch, which a period of at least a block ensures
   * - ``a_one_dump_pending``, ``a_dump_stable``, ``a_one_record_pending``, ``a_record_stable``
     - no dump or LATCH record is produced while the previous one waits, and a waiting one holds
   * - ``a_scout_first_epoch``, ``a_scout_epoch_found``
     - the scout and the code NCO agree on the first epoch of the block
   * - ``a_one_epoch_per_block``
     - a channel has at most one code epoch per block
   * - ``a_swap_at_scout_epoch``
     - a swap is applied at the epoch it was reported for

Note that ``a_one_epoch_per_block`` makes a code period of at least 1,024
samples a requirement of the correlator. All codes the requirements name
have a period of at least 1 ms (40,920 samples), and the specification has
TRK reject a code rate above len × 2\ :sup:`22` (``BAD_RATE``) for this
reason. The channel manager makes that check on the exact rate before the
TRK propagation. The loops apply the same limit to every code rate word
they write, so a DLL update cannot shorten the period below a block
either. For this, each dump carries the code length (``code_len``) of the
code configuration in force for its interval.

``make test-correlator`` runs the unit against a per-sample model of the
tracking arithmetic written from the specification, five runs at 4
channels and three at 48, two of them with a core reset in mid-traffic. The
stand-in manager also issues SYNC restart and wipe shadows, with and
without an advance. In the last run at each size (``+reach``) every channel
runs at a code rate of 2\ :sup:`31` - 1 with a shadow always pending, and
block starts fall 512 whole chips before the code end with fractions above
and below one half, and 511 chips before it. All eight runs pass (906,674
checks). The longest block was 6,545 clocks at 48 channels and 561 at 4
channels, which matches 2 + (``NUM_CHANNELS`` - 1) × 136 + 151 in both
cases.

Area
~~~~

At the layout size ``make synth-unit UNIT=ppy_correlator UNIT_CHANNELS=8
UNIT_LANES=64`` maps the correlator to 35,607 cells with a worst setup slack
of +922.0 ps at the slow corner. The datapath clock gates cost 345 cells at
this size. In the top-level run at the same size, made before the gates
(``make synth-unit UNIT=ppy_top UNIT_CHANNELS=8 UNIT_LANES=64``),
``u_correlator`` is 35,358 cells, against a budget of 40,000 cells. The
48-channel build was not measured with either target. Most of the logic is
adders, and the flow maps every ``+`` to a Kogge-Stone adder, so the design
keeps the adder count down: the shared pair sums and running sums of the
MAC, one adder per accumulator, and one adder per NCO for the steps. Adds
with room for a carry chain are written as ripple-carry sums
(``ripple_sum`` in ``ppy_corr_pkg``), which map to fewer cells. The slack
allows this for nearly every add in the unit, including the fraction add of
the code NCO's base loop and the 43-bit scout trial, which is two ripple
sums in a chain. A chain of ripple adds, like the running sums of the MAC,
is fast because each add's carry starts as soon as the low bits of the add
before it settle.

Registers that would only copy a held value are left out. The setup takes
the settings and NCO words from the manager's answer directly, and the code
prime, the swap report and the sync prompt read the setup, slot and
datapath parameter registers, which hold until the next slot needs them.

Loops
-----

The loops unit (``ppy_loops``) turns each dump into a DUMP record, an NCO
update and an UPDATE record. Its arithmetic is defined bit for bit in the
Loop arithmetic section of the specification. This section is about how it
is built.

Dump queue and state
~~~~~~~~~~~~~~~~~~~~

Dumps queue in a ``ppy_ram_1r1w`` FIFO of ``NUM_CHANNELS`` entries of 609
bits (``dump_t``), one block's worth, and the correlator is not held off.
Filter state
lives in a second ``ppy_ram_1r1w`` of ``NUM_CHANNELS`` entries of 289 bits
(``loop_state_t``: the three 64-bit integrators, the last carrier word, the
low 24 bits of the last epoch time, the stored prompt for the FLL, a valid
bit and the task number), read in ``S_DUMP`` and written when the engine
finishes. Both RAMs are built from macros at every size (``SMALL_MACROS``).
At 8 channels the state alone is 2,312 bits, below the wrapper's usual
threshold, and its flops and read multiplexer would put the unit over its
40,000-cell budget. A dump is taken only when the output FIFOs can hold its results. The
control sequence per dump is:

.. list-table::
   :header-rows: 1

   * - State
     - Work
   * - ``S_IDLE``
     - pop the dump FIFO when it is not empty and the record FIFO has two free entries and the update FIFO one
   * - ``S_DUMP``
     - dump arrives from the FIFO RAM and the state RAM read is issued
   * - ``S_STATE``
     - DUMP record pushed, reseed decided, interval flag, spacing product and elapsed samples *M* registered
   * - ``S_START``
     - engine started, shortfall *N* - *M* of a truncated dump registered (0 for every other dump)
   * - ``S_RUN``
     - wait for the engine, then write the state back and push the update and UPDATE record

Loop engine
~~~~~~~~~~~

``ppy_loop_engine`` runs one fixed micro-program of 91 operations per dump.
Operations issue in order, one a clock, and an operation waits only while
one of its registers has a result pending. The program is ordered by a list
schedule over its data dependences, so that independent steps fill the gaps
of the unit pipelines, and the adds of the filter update run as trees. With
the unit latencies below the schedule takes 111 clocks from start to done,
and a dump 115 clocks in the unit with its four control states, against the
136 that 48 back-to-back dumps allow. Four pipelined units share the work:

.. list-table::
   :header-rows: 1

   * - Unit
     - Stages
     - Work
   * - multiplier
     - 3
     - operands, then one 17 × 17 product, then normalize (gain products) or shift (filter terms and the pieces of the rate rescale)
   * - adder
     - 3
     - operands, then one 64-bit add or subtract (or the largest of four magnitudes for a normalization), then clamp (the code rate word against 1 and *W*\ :sub:`max`), round or normalize shift
   * - gain table
     - 3
     - registered ROM entry and step (``ppy_loop_gain_table``), then step times fraction, then interpolated value and normalization
   * - CORDIC
     - 17
     - input register, 16 iterations on eight stages in two passes (``ppy_loop_cordic``), rounding and output register

The register file keeps only what the program writes. The dump fields, the
filter state read at the start and the spacing factor are read in place
from the unit's holding registers, which do not change while the engine
runs. Each stored register has its own width (64 bits for the integrators
and the wide temporaries, 26 for a gain, 16 for an angle), and write ports
and operand paths exist only where an operation of the program uses them.
Both are derived from the program at elaboration. The bandwidth terms,
interval ratios and gains share ten gain registers, and the wide
intermediate values six temporaries, assigned by their live ranges over
the scheduled program. We keep the register file in flops rather than a
RAM because the program reads two operands and the units write up to four
results in one clock.

``make synth-unit UNIT=ppy_loops UNIT_CHANNELS=8 UNIT_LANES=64`` gives
39,050 cells with the dump FIFO and the state in 21 RAM macros, and a worst
setup slack of +662.3 ps at the slow corner on the synthesized netlist.
Without the code rate limit it gave 38,965 cells in 20 macros and +536.1 ps.
The 14 bits of the code length take the dump FIFO from 13 macros of 46
bits to 14 at this size. The worst path ends at the normalize shift
amount, after the largest of four magnitudes in the adder's second stage,
and the clamp is not among the 20 worst paths.
``make synth-unit UNIT=ppy_loops`` gave 39,024 cells in 15 macros and
+643.9 ps at full size, measured before the BOC spacing factor's floor was
lowered from 8,192 to 256. Note that the flow keeps the netlist of an
earlier run in the unit's work area, so the work area must be removed
before a run at another size.

Two values are fixed for a dump and are formed before the engine starts:
the spacing factor σ, from the product of the early spacing and the high
half of the code rate taken in ``S_STATE`` and the dump's modulation, and
the flag that the interval length does not change, which makes both
interval ratios exactly one. The ratio operation runs the CORDIC in its
ratio form on the two mantissas and adds the exponent difference of the two
lengths when it writes the result.

The last stage of the adder clamps the code rate word to 1 and
*W*\ :sub:`max` = min(2\ :sup:`31` - 1, len × 2\ :sup:`22`), after the
add of *C*' and the proportional term. Only the word written to
``R_CODE_WORD`` is limited, and *C*' goes back to the state unchanged. The
length is the dump's ``code_len``, read in place like the other dump
fields. The signed high word of the sum never exceeds 2\ :sup:`31` - 1,
so the stage compares only for codes shorter than 512 chips. Their limit
len × 2\ :sup:`22` has 22 low zero bits, and we compare 9 bits and OR the
22 low bits of the word instead of using a wide add. A length of 0, which
TRK never admits, gives the word 1. Note that a rate pushed past
2\ :sup:`31` - 1 wraps the 64-bit sum modulo 2\ :sup:`64`, as the
specification has it, and the word then becomes 1. A channel at the top
of the admitted range therefore has no room above it.

The truncated-dump term S(*R*', q) is formed from the stored rate *R*
rather than from *R*', early in the program while the CORDIC works on the
discriminators, so it stays off the path to the carrier word. The two are
equal whenever the term is not zero, because a truncated dump runs with
zero discriminators and *R*' = *R*. The third ratio gives q, which is
written as zero when the shortfall is zero, and its four pieces are summed
into a temporary and subtracted from *F* before the carrier word is formed.
The shortfall's exponent is registered one clock after the start, and the
ratio that uses it is issued later than that.

The CORDIC runs iteration *i* and *i* + 8 on the same stage. An operation
that has passed stage 7 once loops back into stage 0, and the engine holds
a CORDIC operation in the clock before that happens, so at most eight
operations enter in any sixteen clocks. A dump needs eight (three
vectorings, the FLL angle, the DLL quotient, the two interval ratios and the
shortfall ratio), so the fold costs at most a clock of issue.

The gain ROM is generated by ``dv/unit/loops/gen_gain_table.py``, which
also writes the table in the specification. It holds 17 rows of five
coefficients, each with its step to the next row, as one registered ROM
per coefficient (the flow refuses a single ROM over 4,096 bits), so the
interpolation needs one ROM read and a 16 × 4 product. The wide product of
the carrier word change and the carrier ratio (32 × 32 bits) is split into
four 16 × 16 products, and the rate rescale into four 16-bit pieces of the
rate, so no stage in the unit holds more than one 17 × 17 product or one
64-bit add.

Outputs
~~~~~~~

Records and updates leave through two 2-entry flop FIFOs (``ppy_loop_fifo``)
with valid and ready. The DUMP record of a dump always enters its FIFO
before the UPDATE record.

``make test-loops`` sends 48 dumps back to back while the host refuses
records for 400 clocks and reports the clocks they take to drain. The unit
must finish each dump within 10,000 clocks of its arrival to meet the NCO
update rule, which leaves a wide margin.

Checks
~~~~~~

``ppy_loops_checker`` holds that a dump is only offered while the dump
FIFO has room, the FIFO level stays within ``NUM_CHANNELS`` and no pop meets
an empty FIFO, the output FIFOs do not overflow, the engine only starts when
idle, a waiting update or record holds its value, and each dump finishes
within 10,000 clocks of its arrival.

``make test-loops`` also checks all outputs bit-exactly against a C++
model written from the specification and measures the loop noise
bandwidths. The random dumps draw code lengths below and around 512
chips, so the code rate limit applies to many of their words. A directed
case starts channels of 64 and 511 chips at exactly len × 2\ :sup:`22`
and pushes the rate up and down with a DLL error. It runs the same dumps
on a 16,383-chip channel and checks that each limited word is the smaller
of that channel's word and *W*\ :sub:`max`. A 512-chip channel above
511 × 2\ :sup:`22` must follow the unlimited word. The measured figures
are in the Measured loop behaviour table of the specification.

Channel manager
---------------

The channel manager (``ppy_chan_mgr``) executes TRK, SYNC, RECFG, STOP and
LATCH, keeps the settings, generation, task number and NCO words of all
channels, and is the only writer of the slot struct that the correlator
reads. It is split into eight modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ppy_chan_mgr``
     - block tracking, slot protection masks and the connections between the parts
   * - ``ppy_chan_mgr_exec``
     - command executor, checks, result table lookup, TRK start stage and LATCH arming
   * - ``ppy_chan_mgr_check``
     - serial tcoh and bandwidth products of the checks
   * - ``ppy_chan_mgr_trk``
     - serial TRK arithmetic
   * - ``ppy_chan_mgr_store``
     - per-channel state, the three settings RAMs and the slot server
   * - ``ppy_chan_mgr_update``
     - admission of loop updates
   * - ``ppy_chan_mgr_sync``
     - the secondary sync of every syncing channel, from restart to wipe
   * - ``ppy_chan_mgr_swap``
     - SWAP record queue of 4 entries

State
~~~~~

Control state is kept in flops in ``ppy_chan_mgr_store``: the channel state
(idle, tracking, syncing), the generation and task number, the shadow
pending, condition and restart flags, the 4-bit shadow version, the bank
select, the TRK init and latch flags with their blocks, and the secondary
code settings (slot, length, wipe, polarity) for the active and the shadow
side. Flop copies of the fields that commands check (samples per chip,
whether the modulation is BOC and whether it is TMBOC, len, tcoh and the
spacings) let the executor check a command without a RAM read.

The wide settings live in three ``ppy_ram_1r1w``:

.. list-table::
   :header-rows: 1

   * - RAM
     - Words
     - Content
     - Written by
   * - task
     - ``NUM_CHANNELS`` × 131
     - carrier ratio, code settings, init chip, fraction and mask index
     - a landing TRK
   * - bank
     - 2 × ``NUM_CHANNELS`` × 65
     - spacings and loop settings, two banks per channel
     - a landing TRK (bank 0), RECFG and the sync wipe (the inactive bank)
   * - NCO
     - ``NUM_CHANNELS`` × 64
     - carrier and code words
     - a landing TRK and loop updates

A RECFG writes the bank that is not active, and a swap only flips the
channel's bank select. The SYNC restart is the exception. Its shadow is the
active bank with new secondary code settings, so its swap leaves the bank
select alone and only copies the shadow secondary settings into the active
ones.

The correlator needs a channel's whole slot struct (``chan_slot_t``, 525
bits) one clock after its slot read, which three RAM reads cannot give. We
use the fact that it reads the channels in order. After each slot read the
store fetches the next channel's task word, NCO words and both banks into a
prefetch buffer (two RAM clocks, because the bank RAM has one read port),
and a write to the prefetched channel also lands in the buffer. A prefetch
read waits for a clock in which nothing writes the same word, because the
RAM would return the old one. The slot struct is then formed from the
buffer and the flops in the clock after the read.

Executor
~~~~~~~~

Commands run one at a time through ``EX_IDLE``, ``EX_DECODE``,
``EX_LOOKUP``, ``EX_CHECK``, ``EX_TRK``, ``EX_COMMIT`` and ``EX_LATCH``. The
manager is ready for a command only in ``EX_IDLE``, and every command ends
in exactly one acknowledgment. The checks need len × samples per chip ×
tcoh and each bandwidth × tcoh_samples. Parallel multipliers for these are
large for a check that runs once a command, so ``ppy_chan_mgr_check`` forms
them on one shift-add adder, most significant multiplier bit first: 6 clocks for the samples per
chip, 8 for tcoh and 8 for each bandwidth. It starts in the first
``EX_CHECK`` clock, and ``EX_CHECK`` waits the 39 clocks for its result. A
command then takes about 45 clocks, so 48 RECFGs still fit in a small part
of one block. A TRK that goes back to ``EX_CHECK`` for a new start block
keeps the results, because its fields have not changed. The checks of each
command are made in the order of the specification, as one priority chain
per opcode. The BOC spacing limit (3 × d1 below the samples per chip) needs
only 3 × d1, which is d1 shifted plus d1. The tighter TMBOC limit (12 × d1
below the samples per chip) is that sum shifted by two more bits.

TRK arithmetic runs in ``ppy_chan_mgr_trk``, all serial: a shift-add
multiplier forms Doppler × ratio and then rate × Δ with one 34-bit add a
clock, and two restoring reducers take the chip modulo len and modulo 33.
From the step counts of its state machine a TRK takes 115 clocks from start
to done. The rate check (``BAD_RATE``) is made on the exact rate before the
propagation, and a TRK that fails it or the reference-time check skips the
propagation.

A TRK from an ACQ result first goes through ``EX_LOOKUP``. In
``EX_DECODE`` the executor puts the tag and peak on the lookup port of the
search, and the answer comes one clock later and is held for the rest of
the command. ``EX_CHECK`` then adds the two handoff checks
(``TAG_NOT_FOUND`` and ``BAD_DESCRIPTOR``) at the head of the TRK checks,
and from ``EX_TRK`` on the command runs as an explicit TRK with the
looked-up code slot, len, chip, fraction, Doppler word and reference time.
Because the lookup happens when the executor takes the command, the table
is read as it stands then, which is the rule in the specification's Start
and stop section.

Start, swaps and updates
~~~~~~~~~~~~~~~~~~~~~~~~

An accepted TRK goes into a one-entry start stage with start block
block_now + 2. It lands (writes the task RAM, bank 0, the NCO words and the
init fields of the channel) as soon as an idle channel is not protected,
and for a running channel only after the correlator has read that channel
for the block before the start block. So a re-tasked channel keeps its old
task and generation up to its start block. For example, a TRK decoded while
block 1,000 is the newest block starts at block 1,002, and its
acknowledgment says so. A second TRK waits in ``EX_DECODE`` until the first
one has landed, and a RECFG, SYNC or STOP for a channel with a TRK in the
stage waits there too, so it applies to the new task. A TRK that is held in
``EX_COMMIT`` until its start block arrives takes a new start block and
runs its arithmetic again.

A channel is protected from its slot read to the end of its busy window and
any swap report (slot time 0 to 15), and every guarded write to it waits
while it is. A RECFG that arrives in the slot of a pending swap is therefore
written after the slot, and the swap report names the shadow version the
correlator was given (design review, DR-7).

The writers of a channel are kept apart by a few fixed rules, so that no
two of them meet on a RAM port or on one channel:

* A landing TRK has the task, bank and NCO write ports to itself. A RECFG
  commit waits for a clock without a landing, and loop updates are held
  off while any TRK lands.
* The sync wipe writes only in a clock with no landing, no RECFG commit
  and no command on the same channel, and retries otherwise.
* STOP and TRK wait in ``EX_COMMIT`` while a sync cancel is still waiting
  to be sent, because the cancel register holds one channel.

A swap report updates the generation, copies the shadow secondary settings
into the active ones and, except after a restart, flips the bank select.
SWAP records wait in the 4-entry
queue for the host. An NCO update is taken into a holding register and
written when its channel is not protected, and dropped (and counted) when
its task number is no longer the channel's at that point, so a late update
cannot reach a re-tasked channel (design review, DR-8).

LATCH arms the latch fields of each running channel in the mask with the
next block number. It writes channels as they leave protection and is
acknowledged when the whole mask is written.

Secondary sync side
~~~~~~~~~~~~~~~~~~~

``ppy_chan_mgr_sync`` follows each channel through the three steps of the
specification's Secondary code synchronization section. Its state per
channel is a phase in flops (``SYNC_NONE``, ``SYNC_RESTART``, ``SYNC_JOB``,
``SYNC_RUN``, ``SYNC_RESULT``, ``SYNC_WIPE``), K, a long-code flag, and the
delay and polarity of the result. The follow-on tcoh and bandwidths wait
from the SYNC to the wipe in a ``ppy_ram_1r1w`` of ``NUM_CHANNELS`` × 55.

.. list-table::
   :header-rows: 1

   * - Phase
     - Left when
     - What happens then
   * - ``SYNC_RESTART``
     - the swap report of the restart arrives
     - the store keeps the bank, copies the new secondary settings and takes the new generation
   * - ``SYNC_JOB``
     - the job is loaded into the job register
     - the job carries the task number and the generation that the restart gave
   * - ``SYNC_RUN``
     - a result arrives whose task number is the channel's
     - delay and polarity are kept
   * - ``SYNC_RESULT``
     - the wipe shadow is written
     - the inactive bank gets the follow-on loop settings and the current spacings, and the shadow gets the wipe, the polarity and the secondary-epoch condition
   * - ``SYNC_WIPE``
     - the swap report of the wipe arrives
     - the bank select flips and the channel returns to tracking

The accepted SYNC itself writes the restart shadow in the store (state
syncing, shadow pending at the next code epoch, restart flag set) and the
follow-on settings in the RAM. While a channel is in ``SYNC_WIPE`` its slot
struct carries the delay as the shadow's secondary advance, which the
correlator uses for the epoch condition (see Correlator). STOP or TRK moves
the channel to ``SYNC_NONE`` from any phase.

The job register towards the sync unit holds one job or one cancel. A cancel
always goes first, and jobs are picked lowest channel first. Results are
taken in every clock after the first clock out of reset, and a result that
does not match a channel in ``SYNC_RUN`` with the same task number is
dropped. The wipe writer picks the lowest channel in ``SYNC_RESULT`` whose
shadow is free, reads its follow-on settings and writes in the next clock
if the rules above allow. A channel waits in ``SYNC_RESULT`` while a RECFG
swap of its own is pending, which is how the wipe comes after that swap.

The spare regions of the sync pool count as claimed while
``sync_mgr_long_busy`` is high or while any channel with a long code is in
``SYNC_RESTART``, ``SYNC_JOB`` or ``SYNC_RUN``. That second term covers the
time before the job reaches the sync unit, so the manager never sends a
second long job.

Checks
~~~~~~

``ppy_chan_mgr_checker`` holds that commands and acknowledgments pair one
to one with matching ID and opcode, a waiting acknowledgment, SWAP record
or sync job holds, no guarded write hits a channel whose slot is busy or
being read, an update from a dump of block *b* lands before the channel's
read of block *b* + 1, a swap report matches the pending shadow and its
version, the SWAP queue does not overflow, each channel is read once a
block, a TRK lands before its start block is read, there is one result
table lookup at a time and each is answered once, no long job is sent
while the spare regions are busy, no sync cancel is lost, and no wipe is
written in the clock a TRK lands. ``ppy_chan_mgr_store_checker`` holds
that the slot is served from the prefetch of the channel read, a swap
report names the channel served, and no two writers meet on the bank or
NCO RAM.

``make test-chan-mgr`` sends random commands, SYNC among them, against
stand-ins for the correlator, the loops, the search table and the sync
unit, four seeds at 8 channels and two at 48. All six runs pass (92,324
checks).

Secondary sync
--------------

The sync unit (``ppy_sec_sync``) folds the prompt I of syncing channels into
per-bit sums and correlates them with the secondary code at every delay.
Its arithmetic is defined in the Secondary sync section of the
specification. The unit takes every prompt the correlator sends, gets its
jobs from the channel manager and gives its result to both the manager and
the host. It has three modules: ``ppy_sec_sync`` (job table, prompt path and
pool), ``ppy_sec_sync_engine`` (correlation and peak pick) and
``ppy_sec_sync_code`` (secondary code bits).

Jobs
~~~~

A job table in flops holds the job of each channel: its state, task number,
start generation, secondary slot, length, K, whether it uses the spare
regions, and the entry and period counters. The state steps through
``JOB_IDLE``, ``JOB_ACCUM`` (counting prompts), ``JOB_QUEUED`` (all K × Ns
prompts in) and ``JOB_CORR`` (in the engine), and back to ``JOB_IDLE`` when
the result is formed. A job write from the manager overrides everything
else for its channel, so a cancel or a new job in the same clock as a
prompt or an engine step wins.

Only the job's first prompt is matched on the generation. While both
counters are 0 nothing has been counted yet (Ns is at least 2), and then a
prompt is taken only when its generation is the job's start generation.
After that the task number alone decides, so a RECFG swap during
accumulation does not disturb the job.

Accumulation
~~~~~~~~~~~~

A prompt is registered, looked up in the job table and scaled to 16 bits
(>>> 8 with saturation). The resulting pool operation is registered again
and then enters a flop FIFO of ``NUM_CHANNELS`` entries. The pool is a
``ppy_ram_1p`` of (``NUM_CHANNELS`` + 16) × 128 entries of 19 bits. Channel
*c* owns region *c* for codes up to 128 bits, and the 16 spare regions serve
one longer code at a time. A first-period operation writes its entry in one
pool clock, and a later one reads, adds and writes in two. The operations
hold the pool port whenever they have work. No prompt is lost at the rate of
at most one prompt per channel per block.

A counter per channel follows its pool writes from the lookup to the write,
and a job is only handed to the engine once its last write has landed.

Correlation engine
~~~~~~~~~~~~~~~~~~

``ppy_sec_sync_engine`` serves queued jobs one at a time. A scan steps
through the channels one a clock in round robin and starts the first
queued job it finds. The engine works in passes of 16 delays with 16
accumulators of 30 bits. A pass shifts 16 code bits into a window (16
clocks) and then reads one pool entry and one code bit a clock while the 16
accumulators add or subtract the entry. Pool reads only go out in clocks
that the accumulation leaves free. After a pass the accumulators shift out
one a clock into the peak tracker while the next pass fills its window. The
peak tracker keeps the largest magnitude with its delay and sign and the
second largest, and a tie keeps the lower delay.

A job therefore takes ceil(Ns / 16) × (Ns + 16) engine clocks, plus clocks
that the accumulation takes from the pool and clocks spent waiting for code
words. For Ns = 1,800 that is 113 × 1,816 = 205,208 clocks, about 0.5 ms,
against 36 s of accumulation for an L1C pilot at K = 2.

Code bits come from ``ppy_sec_sync_code``, which fetches secondary words in
order through the sync read port of the code memory into a ring of four
words and streams the code as an endless circle. Responses to requests made
before a start or a stop are dropped. The epoch time of each job's first
prompt is kept in a ``ppy_ram_1r1w`` of ``NUM_CHANNELS`` × 48 for the SYNC
record. The result waits in output registers until both the manager and
the host have taken it.

Order with the channel manager and the correlator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A SYNC crosses three units, and its steps rely on the following order, as
it is built:

1. The manager writes the restart shadow when it accepts the SYNC. The
   correlator applies it at the channel's next code epoch, where the code
   NCO restarts the secondary index at 0 with the new length, and reports
   the swap with the new generation at slot time 15.
2. The manager sends the job on that report. The restart period ends at
   the channel's next epoch, which is at least one block later because TRK
   rejects a code rate that would make a period shorter than a block, and
   the loops never write one. The
   job register drains at one job a clock and the sync is always ready, so
   the job is in the job table before the prompt of the restart period
   arrives. The generation check keeps the job from counting the prompt of
   the period before the restart, which arrives in the same slot as the
   report.
3. The result goes to the manager, which writes the wipe shadow with the
   delay as the advance. The correlator then waits for the first epoch at
   which the secondary index that the epoch would get, plus the advance, is
   a multiple of Ns. It applies the wipe and polarity from that epoch sample
   on and restarts the index at 0. For example, with Ns = 20 and a delay of
   7 the swap waits for the epoch that would get index 13, and that epoch
   gets index 0 instead.

A STOP or TRK on the channel sends one cancel ahead of any later job. A
result that is already waiting when the cancel arrives still goes out, and
the manager drops it by its task number.

Checks
~~~~~~

``ppy_sec_sync_checker`` holds that nothing is accepted or offered in reset,
a pool operation always finds room in the FIFO, the engine only reads the
pool when accumulation leaves the port free, the length of a job is 2 to
1,800 and K is not 0, a second long job is not accepted while the spare
regions are busy, results, records and code requests hold until taken, and
code reads stay inside the secondary table. It also ties the engine to the
job table: while the engine runs, its job is in ``JOB_CORR``, its base and
length are that job's, and its entry index stays below the length until the
last MAC. Every live long job holds the spare regions, and every live short
job fits its own region.

``make test-sec-sync`` runs bit-exact random jobs on two seeds, the corner
cases (tied peaks at delays 0 and Ns - 1 among them) and a reduced set of
rate points, and all 13 checks pass. The full rate measurement is ``make
sync-rate``, whose last result is in the Acquisition rate section of the
specification.

Search
------

The search (``ppy_search``) is defined in the Search section of the
specification. It captures a snapshot through the ingress, replays it once
per Doppler bin and group of code phases through a lane array, keeps the
four best peaks, and then runs a few post-passes on the same snapshot to
unfold and refine them before it writes the REC_ACQ record and the result
table entry that TRK reads.

Modules and state
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Job
     - State it holds
   * - ``ppy_search``
     - connections, segment carriers, lane split, lane clock gate
     - the carrier word of each lane segment
   * - ``ppy_search_command``
     - ACQ and ABORT intake, field checks, and the products and rate check of an ACQ on one 32 × 8 multiplier
     - the command under check, ACQ queue of 4 (``QUEUE_DEPTH``) and acknowledgment FIFO of 8 (``ACK_FIFO_DEPTH``), both in RAMs
   * - ``ppy_search_sequencer``
     - capture, bin setup, pass bookkeeping, replay stage, preloads, drain, sort, record issue
     - the running job, the setup of the next bin, sample, interval, pass and cycle counters
   * - ``ppy_search_snapshot``
     - capture writes and replay reads
     - snapshot RAM, its validity, decimation, length and S0
   * - ``ppy_search_replica``
     - two replica stream units with their code words
     - chip, fraction and rate of up to four sub-streams per unit, two words each, and the first word of the code
   * - ``ppy_search_lanes``
     - carrier wipe, replica registers, coherent sums and unload
     - active and shadow replica codes, lane sums and capture chain of every lane, and the sums of every segment
   * - ``ppy_search_power``
     - power and noncoherent sums
     - two banks of ``NUM_LANES`` sums
   * - ``ppy_search_peaks``
     - peak scanner, peak list, noise sum and cell count
     - the four held peaks
   * - ``ppy_search_post``
     - unfolding and refinement passes and the handoff values
     - bin words, lane phases and winners of each peak
   * - ``ppy_search_results``
     - REC_ACQ record, result table and lookup
     - tags and peak valid bits of the four table entries in flops, and the lookup answers in a RAM of five slots
   * - ``ppy_search_multiplier``
     - serial multiplier, one instance in ``ppy_search`` shared by the bin setup and the post-passes
     - its partial product

The lane array runs on ``lanes_clk`` from ``ppy_clock_gate``, which is
enabled while the sequencer is out of ``S_IDLE``. Everything else in the
search runs on the core clock.

Commands
~~~~~~~~

``ppy_search_command`` takes one command at a time into its check register,
and only while the acknowledgment FIFO has room for the most
acknowledgments one command can cause (an ABORT with a full queue). The
field checks of the Commands table that need no product are made as the
command is taken. An ABORT or an unknown opcode is decided two clocks
later. An ACQ needs 13 products for its other checks, and we form them on
one 32 × 8 multiplier with a 40-bit accumulator behind it. Each product is
registered and added in the next clock, so no clock holds both a product
and a wide add. Counting from clock 0, in which the ACQ is taken, the
check runs as follows:

.. list-table::
   :header-rows: 1

   * - Clock
     - Product registered
     - Accumulator, test or store
   * - 1
     - step × (bins - 1)
     -
   * - 2
     - first × ratio, byte 0
     - first + step × (bins - 1), the last bin's Doppler word
   * - 3 to 5
     - first × ratio, bytes 1 to 3
     - Doppler word tested and kept in clock 3, bytes 0 to 2 added
   * - 6
     - *T* = (len × *s*) × tcoh
     - byte 3 added
   * - 7
     - *D* × code Doppler of the first bin
     - *T* kept
   * - 8
     - last × ratio, byte 0
     - *R* of the first bin tested
   * - 9 to 11
     - last × ratio, bytes 1 to 3
     - bytes 0 to 2 added
   * - 12
     - *N* = *T* × nnc
     - byte 3 added
   * - 13
     - *D* × code Doppler of the last bin
     - *N* kept
   * - 14
     -
     - *R* of the last bin tested, decision (queue write or acknowledgment)

A product of a Doppler word and the ratio adds each byte's product to the
sum so far shifted right by 8. After the fourth byte the accumulator holds
the full product shifted right by 24, and its upper 32 bits are the code
Doppler (the product shifted right by 32). The rate product takes the code
Doppler from there in the next clock. *R* = 2\ :sup:`32` / *s* + *D* ×
code Doppler is tested on the registered product without a wide add,
because 2\ :sup:`32` / *s* changes only bits 30 and up. The last bin's
Doppler word is tested against the signed 32-bit range, and each *R*
against 0 to 2\ :sup:`33` - 1. The decision takes the first failing check
in the order of the specification. The first and the last bin decide the
rate check, because the bins' Doppler words move one way and *R* never
falls as the Doppler word rises.

For example, take 4 input samples a chip, *s* = 1 and ratio 0xFFFF_FFFF.
A first Doppler word of 0x4800_0000 leaves the code Doppler 0x47FF_FFFF in
the accumulator in clock 7. The product registered in that clock gives
*R* = 0x2_1FFF_FFFC, which fails its test in clock 8, and the ACQ is
refused ``BAD_RATE`` in clock 14.

The multiplier is busy in every clock from 1 to 13. *T*, *N* and the rate
product of the first bin sit between the two byte chains, so each rate
product finds its code Doppler in the accumulator. An acknowledgment
decided in clock 14 reaches the port in clock 16, and the command ready
returns so that the next command can be taken in clock 15. The check
acknowledgment always finds room in the FIFO, because at most one entry
was in use when the command was taken and the sequencer can add only one
acknowledgment for each ACQ that runs or is queued (five at most).

``make synth-unit UNIT=ppy_search UNIT_LANES=64`` gives 126,019 cells and
a worst setup slack of +769.1 ps at the slow corner, on a path from a bank
RAM of the power unit to the peak scanner's cell value. On the same
netlist the worst paths into the check's product register and accumulator
have +833.5 ps and +847.2 ps. On its own the command unit gives 6,262 cells
(``make synth-unit UNIT=ppy_search_command UNIT_LANES=64``), 74 more than
with the multiply-add in one clock.

Every acknowledgment goes through one FIFO. When several are ready in one
clock, the check result goes in first, then the queue drain of an ABORT, and
the sequencer's acknowledgment of the running ACQ waits until it gets in. An
ACQ is taken from the queue as soon as the sequencer is idle, so the queue
holds the four ACQs behind the running one. The queue is a RAM that is read
every clock at the address of the next head, so the head is ready in the
clock the sequencer takes it. An ACQ written in the clock before is not yet
in that read, and then comes from the check register, which is never
reloaded in the clock of a queue write.

Every output of the search comes from a register, so a path that crosses
into another unit starts at a flop. The one exception is the lookup answer,
which comes from the handoff store's RAM output through a select on the
found flag. The command ready is registered and is
formed from the next values of the check stages, the ABORT drain and the
acknowledgment count. The head of the acknowledgment FIFO moves into an
output register, so an acknowledgment leaves one clock after it enters the
FIFO. The FIFO is a RAM read at the next head like the queue, and an entry
written in the clock before comes from a register copy of it. The sequencer registers the capture start and abort for the ingress,
which sees each one clock after the state decides it. An abort needs
``S_CAPTURE``, which comes after the start, so the ingress always has the
start first.

ABORT is never queued. It acts as it leaves the second check stage, two
clocks after the search takes it, and the search takes it only once the
check of an ACQ before it is decided. In that clock the sequencer stops the
capture or the passes, and the queue is then drained as ``ABORTED``. A
sample gap from the ingress invalidates the snapshot and the result table,
and ends a search in its passes the same way as an ABORT. Either one after
the acknowledgment sends the sequencer straight to ``S_RECORD``, which
writes a truncated record.

Sequencer
~~~~~~~~~

A search steps through these states:

.. list-table::
   :header-rows: 1

   * - States
     - Work
   * - ``S_START``
     - reuse check, or invalidate the snapshot before a capture
   * - ``S_CAPTURE_REQUEST``, ``S_CAPTURE``
     - capture through the snapshot writer, acknowledged when it ends
   * - ``S_FIRST_PHASE``
     - counters cleared, window start reduced modulo the folded phases (one subtraction a clock), which sets the main-pass start chip
   * - ``S_SIDEBAND``, ``S_SETUP_CARRIER``, ``S_SETUP_DOPPLER``, ``S_SETUP_RATE``
     - one product each on the serial multiplier (sideband word × D, Doppler × D, Doppler × ratio, code Doppler × D)
   * - ``S_PRELOAD``
     - replica preload of the first pass or of a post-pass, which starts when the preload is done
   * - ``S_PASSES``
     - main passes, each opened on a complete replica preload, with the setup of the next bin running while the current bin replays
   * - ``S_DRAIN``
     - wait for the last pass to leave the lanes, the power unit and the scanner
   * - ``S_SORT``
     - start the sort of the peak list and the post-pass unit
   * - ``S_POST``
     - run each post-pass that ``ppy_search_post`` asks for
   * - ``S_RECORD``
     - issue the record and the table entry

The serial multiplier takes eight bits of its unsigned operand a clock and
registers each partial product before the add. A bin setup needs three
products (the sideband word is formed once per search), about 25 clocks
from the start of the last pass of the bin before, and the fresh replica
preload of the new bin starts as soon as it is ready. The bin setup and the
post-passes share the one multiplier. The sequencer only multiplies before
the last main pass ends and the post-pass unit only after ``S_SORT``, and
``ppy_search`` hands the multiplier to the post-pass unit while it is
active.

A pass opens only when the replica preload for it is done
(``preload_done``). At the last sample of a pass the sequencer opens the
next one in the same clock if the preload is done, so the passes run back
to back. Otherwise it stops the replay after that sample and opens the next
pass in the clock in which the preload is done. The first pass and every
post-pass wait for their preload in ``S_PRELOAD`` in the same way. The
Replica streams section shows that a preload is done in time in every
search the checks admit, so in normal operation the replay never stops. The
unit test forces the stop to check the stages behind the replay.

The peak list is sorted in place by six compare-and-swap steps on
neighbouring slots, one a clock, which is a stable bubble sort of four. The
post-pass unit first reads the list after its four offset products, more
than 20 clocks later.

Main-pass pipeline
~~~~~~~~~~~~~~~~~~

One snapshot sample a clock goes through the following stages. The pass
boundary and interval markers travel with the sample, so the stages behind
the replay need no control of their own between passes. A stop of the
replay before a pass only leaves them clocks without a sample, as before
the first pass. In such a clock the lane and segment sums add zero, the
replica registers and carrier phases hold, and no interval is open, since
every interval ends with its pass. The power unit works on the unload and
the scanner on a finished bank, so both only start later.

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - read
     - ``ppy_search_snapshot``
     - RAM read at sample / 16 in one half of one of four banks
   * - replay
     - ``ppy_search_sequencer``, ``ppy_search_snapshot``
     - 4-bit code of the sample picked and turned into I and Q levels, markers aligned
   * - sample
     - ``ppy_search_lanes``
     - sample and replica top value registered, segment carrier phases stepped (phase 0 at the first sample of a pass)
   * - wipe
     - ``ppy_search_lanes``
     - carrier wipe with the ±16 cos/sin table, once per segment
   * - segment
     - ``ppy_search_lanes``
     - one broadcast register per segment for the wiped sample and its triple, the replica codes and the markers
   * - add
     - ``ppy_search_lanes``
     - 27-bit lane sums and 28-bit segment sums of I and Q, copied to the capture chain with the last sample of an interval
   * - unload
     - ``ppy_search_lanes``
     - coherent sum of the lane leaving the capture chain, formed from its lane sum and its segment sum

There are 16 segments (``NUM_SEGMENTS``), so no broadcast register drives
more than 32 lanes at 512 lanes. Lane *l* takes replica stage *l*, and the
replica register shifts one stage a clock from the top lane down.

``ppy_search_power`` takes one unloaded lane a clock through four stages:
scale and saturate to 16 bits (and read the lane's old sum), square both
components (one 16 × 16 product each), add and drop 7 bits, then the
saturating add and write back. Each pass in flight owns one of two banks,
each a ``ppy_ram_1r1w`` of ``NUM_LANES`` × 32 in macros at every size. The peak scanner
(``ppy_search_peaks``) reads the finished bank of one pass while the power
unit fills the other, forms the cell values (both halves added in sideband
mode), finds local maxima and updates the list of four peaks in two clocks.
Candidates leave the scanner at least two clocks apart, so a candidate
never meets a list that the one before it is still changing. The scanner
also adds every cell into the noise sum and the cell count.

The scanner counts the folded phase of each cell from the reduced window
start and wraps it to 0 at the folded phase count. A window can run on past
that count, so every cell after the wrap and every peak taken from it
carries a wrapped bit. The lane index of a peak is then its folded phase
plus the folded phase count. For example, a fold 4 window from chip 250 at
len 1,024 and spc 1 gives a peak at chip 258 the folded phase 2, the wrapped
bit and the lane index 258.

The unload of one interval takes ``NUM_LANES`` clocks and must end before
the next interval ends, which is why the ACQ check asks for a coherent
interval of at least ``NUM_LANES`` + 64 samples.

Lane array
~~~~~~~~~~

The lanes are most of the search, so each one is kept to a register stage
for its replica value, an adder and a capture stage for each of I and Q.
Nothing in a lane multiplies, subtracts or extends a sign. The replica value
*r* of a pass lies in [-*L*, *L*] and has the parity of *L*, because it is a
sum of *L* values of ±1 (*L* = 1 in the post-passes). The segment register
turns it into the lane code *v* = (*r* + *b*) / 2, with the bias *b* = 4 for
an even *r* and 1 for an odd one, so *v* is 0 to 4. It also holds the wiped
sample *w* and 3\ *w*, set to zero when no sample is valid, and a flag that
says whether a sample is valid. For every valid sample a lane adds *v* × *w*
+ 512 to its lane sum *A*, with *v* × *w* picked from 0, *w*, 2\ *w*, 3\ *w*
and 4\ *w*, and each segment adds *w* + 1024 / *b* to its segment sum *W*.
Since *r* = 2\ *v* - *b*, the offsets cancel and the coherent sum of the
lane is

  *C* = 2\ *A* - *b* × *W*

which the unload stage forms for one lane a clock, with *A* from the capture
chain and *W* and *b* of the lane's segment. For example, at fold 4 a lane
with *r* = -2 keeps *v* = 1 and adds *w* + 512, and a lane with *r* = 4 keeps
*v* = 4 and adds 4\ *w* + 512. The bias is the same for every sample of a
segment in an interval, which an assertion checks.

The offset keeps the lane addend positive. *v* × *w* is a 10-bit signed
value, and adding 512 to it only inverts its top bit, which the lane does
with the segment's valid flag, so a clock without a sample still adds zero.
Above its tenth bit the lane adder is then an incrementer, about half the
logic of the sign-extended add it replaces. The segment register carries
*w* + 1024 / *b* ready for the segment sum, so that sum stays a single add.

The ACQ checks (Search, Commands, in the specification) limit *N* = *T* ×
nnc to 262,144 samples, so one interval has at most that many. With \|*w*\| at most 66 (3 ×
(14 + 8) for the largest table pair) and \|*r*\| at most 4, \|*C*\| stays
below 262,144 × 66 × 4 = 69,206,016. That needs 27 bits and a sign, so *C*
and *W* are 28 bits and computed modulo 2\ :sup:`28`, which is exact. Only
2\ *A* enters *C*, so *A* is kept modulo 2\ :sup:`27` in 27 bits. A smaller
bound would have to use the carrier sequence, which we do not rely on.

The sums have no enable, because a lane adds zero while no sample is valid.
The adder is written as a ripple carry, which synthesis keeps far smaller
than the prefix adder it builds from a plus, and it fits in the clock with
room to spare. The sums clear in the clock in which the first sample of an
interval enters the segment register, which is also the clock of the last
add of the interval before. The first sample then adds to zero, and a clock
without a sample inside an interval changes nothing. The last add of an
interval also loads its result into the capture chain, which shifts one
lane a clock towards lane 0 in every clock without a load, so no counter or
enable sits in a lane. The unload stage is one register behind the chain,
so the power unit gets lane 0 one clock after the interval's last add and
then one lane a clock.

.. list-table::
   :header-rows: 1

   * - Lane register
     - Bits a lane
   * - active and shadow replica codes
     - 3 + 3
   * - lane sums *A*, I and Q
     - 27 + 27
   * - capture chain, I and Q
     - 27 + 27

A lane costs 554.4 mapped cells, the difference of
``make synth-unit UNIT=ppy_search`` at ``UNIT_LANES=128`` (187,425 cells,
+393.9 ps) and ``UNIT_LANES=64`` (151,944 cells, +492.5 ps) over 64 lanes.
Both runs were made before the rest of the search was reduced. In the
top-level run at 8 channels and 64 lanes the whole search is 122,576
cells.

Replica streams
~~~~~~~~~~~~~~~

``ppy_search_replica`` has two stream units that take turns. The running
unit feeds the active register one value a clock, and the other fills the
shadow register for the next pass, either from a new start phase (a new
bin) or from a copy of the running unit (the next group of the same bin).
The active register takes the shadow at a pass boundary, marked by the
``swap`` flag that travels with the samples. Each unit has up to four fold
sub-streams, each with its current word and the word after it, read through
the search port of the code memory.

The first word of the code is read once when a search starts and held for
both units. The word after the last word of the code is word 0, and the
last word can hold a single chip (len mod 64 = 1), which a stream at spc 1
crosses in one clock, far less than a read takes. A step of two chips from
the last chip of the word before it can even skip that word. So a step that
lands in word 0 takes the held first word, and any other step into a new
word takes the next word. For example, with len = 513 the stream goes from
word 7 into word 8, which holds chip 512 only, and on into word 0. The read
of word 8 was asked for when the stream entered word 7, and word 0 is held.

From its load until the swap that ends its running pass, a sub-stream asks
for its current word and for the word after it (except in the last word of
the code) in every clock in which it lacks that word and no read of it is
pending. So it asks for the next word in the clock after it moves into a
new word, and a unit loaded as a copy asks again for a word whose read was
still pending in the running unit, because that word returns to the running
unit only. A sub-stream needs the next word once it is within two chips of the end of its word, because one step
moves at most two chips, and anywhere in the last word. A unit whose used
sub-streams all have their current word and, where needed, the next one is
primed. The shadow unit steps only while it is primed, and its preload is
done only when all its values are shifted in and it is primed again, so the
running unit starts every pass primed. The checker holds that the running
unit is primed at every replayed sample (``replica_in_time``). This is
stronger than having the current word, so a read that comes late fails the
check before it could change a replica value.

The reads are in time with room to spare. At spc 1 a sub-stream moves one
chip a sample, plus the code Doppler, which is a few millionths of a chip
for a real signal. With fold 4 and both units busy (the running unit
replaying and the shadow preloading), eight sub-streams need a word every
64 clocks each, one word every 8 clocks in all. The code memory offers the
search port the table in every clock after one in which the correlator made
no request, and a read taken then goes ahead of the correlator, so each
correlator read takes at most two clocks from the search. The correlator's
running streamer set reads at most one word per 16 clocks (its code moves
less than 4 chips a clock) and the set being primed three words per slot of
136 clocks. In any 64 clocks at most 8 correlator reads therefore take at
most 16 clocks, and the search has the port in the other 48 or more.

Now take a running sub-stream that moves into a new word in clock *c*. Its
request is up in clock *c* + 1. Ahead of it can be the request already in
the issue register (a word of the shadow unit or the first word of the code)
and the requests of the other three running sub-streams (all four cross
together when len / *L* is a multiple of 64), so it is at most the fifth
grant. The grants take one offered clock each from *c* + 2 on, and the word
is in its register two clocks after its grant, so it is there by *c* + 24.
The stream enters its word at chip 0 or 1 and is within two chips of the
end no earlier than *c* + 61, which leaves 37 clocks of slack at spc 1, 98
at spc 2 and 220 at spc 4. The shadow unit's requests come after the
running unit's and the first word, so a shadow sub-stream is at most the
tenth grant and has its word by *c* + 29, still 32 clocks early. A preload
therefore waits for words only at its start.

Because the rate check of an ACQ keeps every rate below 2\ :sup:`33`, a
stream moves less than two chips a sample at any spc, and the carry of a
step is 0, 1 or 2. At the fastest admitted rate a sub-stream crosses a
word at most once in 33 samples. The eight sub-streams of both units then
need at most one word every 4 clocks in all, and the search has the port in
48 clocks of every 64. A running sub-stream enters a new word at its chip 0
or 1 and needs the next word at chip 62. It reaches that chip no earlier
than *c* + 31, 7 clocks after the word is there. A shadow sub-stream has
its word by *c* + 29, and a late word would only delay its step.

The unit test runs searches at *R* = 2\ :sup:`33` - 1 on codes of 1 to 4
chips, and with fold 4 on a 1,020-chip code and at *T* = ``NL`` + 64. The
replay never waits in any of them. At *T* = ``NL`` + 64 with fold 4 and
this rate, the fresh preload is done 29 clocks before the pass boundary at
64 lanes and 27 clocks before it at 512 lanes (``make search-targets``),
against 29 and 28 at the nominal rate.

A fresh preload takes its first words (two for each used sub-stream) and
then one value a clock, and it is done one clock after it is primed. It
starts when the bin setup is ready, about 25 clocks into the last pass of
the bin before. The tightest case is the shortest coherent interval that the
checks admit, *T* = ``NL`` + 64, at spc 1 with fold 4, where the preload is
done 29 clocks before the pass boundary at 64 lanes (``make test-search``)
and 28 clocks before it at 512 lanes (``make search-targets``), in both
runs with the correlator's heaviest use of the code memory played
throughout. The copy for the next group of a bin starts in the second clock
of a pass and is done about ``NL`` clocks later.

The request leaves the search from a register, so the code memory's
arbiter and RAM address see a flop at the port. The picked request is
loaded into that register when it is empty or granted, and its sub-stream is
marked pending at once. Valid is never withdrawn. When the unit that a
waiting request belongs to is loaded or flushed, or a new search starts, the
request still goes out, and the word that comes back one clock after the
grant is dropped. No request is picked in a load clock, so a freshly loaded
unit never gets a word meant for its earlier contents. A unit asks for words
only from its load until it is swapped out.

Lane split
~~~~~~~~~~

The replica register is made of chains of whole segments. The top lane of
each chain takes its own replica stream, and every segment has its own
carrier word. ``lane_split_t`` gives the segments per chain and per stream
(as log2):

.. list-table::
   :header-rows: 1

   * - Pass
     - Chains
     - Streams
     - Carriers
   * - main
     - one chain of 16 segments
     - the fold sum of stream 0
     - the bin's word
   * - main, sideband
     - two chains of 8 segments, both fed by stream 0
     - the fold sum of stream 0
     - the bin's word plus and minus the sideband word, one per half
   * - unfolding, fold *L*
     - *L* chains of 16 / *L* segments
     - one unfolded sub-stream per chain
     - the peak's bin word
   * - refinement
     - 16 chains of one segment
     - stream *i* for segments 4\ *i* to 4\ *i* + 3
     - the bin word of peak *i* plus one of four offsets

Post-passes
~~~~~~~~~~~

After ``S_SORT``, ``ppy_search_post`` works out each valid peak's Doppler,
carrier and rate words with its own serial multiplier and asks the
sequencer for one unfolding pass per valid peak when fold is above 1, then
one refinement pass for all peaks. For each pass it sets the lane split,
the 16 segment carriers and the start phase and rate of each replica stream,
and the sequencer runs it alone, from a fresh preload to its drain. The
start phases are reduced modulo len by a compare and one add or subtract a
clock. The unit writes the segment carriers in ``ppy_search`` directly,
all 16 at once for an unfolding pass and one a clock with one adder for a
refinement pass, and the registers hold their value through the pass.
The resolved phase of an unfolding winner is formed in the same reduction,
which adds the folded phase count once per chain and once more for a peak
with the wrapped bit.

The winners are picked from the finished sums as the power unit writes the
last interval of the pass, in lane order, without a scan of the bank. An
unfolding pass has one winner, and a refinement pass has one per peak
(lanes are grouped by peak from their top two bits). The lowest lane wins
among equal sums.

After the refinement pass the unit reads three cells of each valid peak
back from the sum bank that the pass filled, through the scanner's read
port (the scanner is idle by then): the centre lane of the winning group
and its two neighbours. The code refinement of the Post-passes section is
then worked out serially. Two clocks form the smallest neighbour and the
differences *x* and *y*, the shared multiplier forms *K* × *y* for the three
constants of the spc, each compared with *x* shifted by 8, and a last
product ρ × *R*\ :sub:`b` moves the lane phase, reduced modulo len like the
start phases. This adds about 40 clocks a peak to the tail and needs no
extra storage beyond the three cells. At spc 4 and for BOC descriptors the
step is skipped.

Without noise the rule leaves about 0.14 chip at spc 1 and 0.06 chip at
spc 2, which is the fit and the eighth-lane step together. Noise takes the
rest of the quarter chip. At spc 1 the neighbour on the far side of the
signal holds little more than the noise floor, so at low C/N0 noise can
pick the wrong side. ``make tb-acq_handoff_sweep1`` and
``make tb-acq_handoff_sweep2`` reached 0.242 chip and 0.073 chip.

Last, the unit works out the handoff phase and Doppler of
each peak, and ``ppy_search_results`` writes them into the free slot of its
handoff store, which becomes the new table entry's slot when the record is
issued. A post-pass never reaches the peak scanner, so it adds
nothing to the noise sum, the cell count or the peak list.

Result table and lookups
~~~~~~~~~~~~~~~~~~~~~~~~

The four table entries are flops: valid bit, tag, the valid bits of the
peaks and the slot that holds the entry's answers. The handoff store is a
``ppy_ram_1r1w`` of five slots of four peaks, each word a whole lookup answer
(S0, code slot, len, descriptor, chip, fraction and Doppler word). The
entries own four slots, and the post-passes write the answers of the
running search into the fifth as they finish each peak's handoff.
A record without the truncated flag replaces the oldest entry, and the new
entry takes the free slot while the oldest entry's slot becomes free. A
truncated search leaves its values in the free slot, where the next search
overwrites them, so no handoff value is ever copied. A lookup from the
channel manager compares the tag against all four entries and picks the
newest match on the tag alone. That entry's valid bit for the named peak
then decides found, and the store is read at the entry's slot in the same
clock, so the lookup answers in the next clock. The manager only looks up
while it holds a TRK, so a lookup can meet a table write in the same clock,
and then sees the table as it was before that write.

Order with the other units
~~~~~~~~~~~~~~~~~~~~~~~~~~

The snapshot writer serves only the search. On the primary code table the
correlator goes first except in a clock in which the search was offered the
table, and host writes come last. The Replica streams section shows that
the search's reads are in time whatever the correlator reads. The ingress
reports a capture's start (with S0), its end or its abort, and a sample gap
at any time. The acknowledgment of an accepted ACQ waits for the end of its
capture, so firmware gets the acknowledgment, then the REC_ACQ record
(``ACQ_DONE`` rises when it is presented), and a TRK from the result can
only find it after that.

Timing
~~~~~~

A pass takes *N* clocks for *N* snapshot samples, and the main passes run
back to back, because the replica preload of each pass is done before the
pass before it ends (see Replica streams). Each post-pass adds its preload
and drain to its *N* clocks, as the Passes and cycles section of the
specification counts them. For the
full L5 search of the requirement (21 bins, 40 groups of 512 phases, *N* =
204,600, spc 2, fold 1) the main passes take 840 × 204,600 = 171,864,000
clocks, or 0.42 s. That figure is the formula, not a measurement.

Checks
~~~~~~

``ppy_search_checker`` holds that acknowledgments, records and code
requests hold until taken, the queue and the acknowledgment FIFO stay
within their depths, the running replica is primed at every replayed
sample, the shadow is completely preloaded at each swap and every pass
starts at a swap, the scanner never reads the bank being summed, and
post-passes start and end with the lane array idle and are never scanned.
It also holds every rate in 0 to 2\ :sup:`33` - 1 that is loaded into a
replica stream a pass uses (``preload_rate`` of a main pass, ``post_rate``
of a post-pass stream) or taken by the scanner (``scan_rate``). Every chip
carry formed for a step must be 0, 1 or 2. This covers the used replica
sub-streams in the clock after a fresh load and in each step, and the
scanner's carries for its next cell and for the start of a bin. The bind
takes the carries from ``u_replica`` and ``u_peaks`` by hierarchical
reference.

``make test-search`` runs the unit at 64 lanes against a NumPy reference
written from the specification (``dv/unit/search/search_ref.py``). It checks
every record, acknowledgment and handoff lookup, and the clocks from the
handshake of each command to its decision as given under Commands. For the
searches at extreme rates it also checks that the replay never waits. All
871 checks pass. The testbench plays the correlator's heaviest use of the
primary code table throughout (a prime every 136 clocks and a code at just
under half a chip a sample), with the code memory's own checker bound. The
searches at *T* = ``NL`` + 64 and on codes whose last word holds one to
three chips exercise the preload and the word reads at their tightest. Three
of those searches run again with ``preload_done`` held low for *N* clocks
after it rises, so the replay stops before every pass and the lanes, the
power unit and the scanner see idle clocks between passes, and each record
must still match. The rate check is tried at both limits of the rate and of
the Doppler word, at the first and at the last bin, with rising and falling
sweeps, and on 40 random ACQs within a few Doppler units of a limit. A
refused ACQ between a search and a reuse of its snapshot must leave the
snapshot to the reuse. ``make search-targets`` measures the targets at 512
lanes and then runs searches at *T* = ``NL`` + 64 with fold 2 and 4, the
last of them at *R* = 2\ :sup:`33` - 1, and on a 513-chip code. Its last
figures are in the Passes and cycles section of the specification.

Host
----

The host (``ppy_host``) is the firmware's view of the block: the AXI4-Lite
register file, the command queue and dispatcher, the acknowledgment and
record path and the AXI4 write master.

Registers
~~~~~~~~~

``ppy_host_regs`` takes AW and W into one-entry holding registers on their
own, and a write executes once both are held and no B response waits. A
read that meets an executing write waits one clock and returns the
written value. A ``CODE_DATA_HI`` write is held until the code memory takes
the word, and only then does its B response go out. The table write is
therefore finished when firmware sees the response. Interrupt bits are set
by events and cleared by writing 1, and an event in the clock of the clear
wins. ``ACQ_DONE`` comes from the search in the clock it presents its
REC_ACQ record, and ``SYNC_DONE`` is formed in ``ppy_host`` in the clock
after the arbiter takes a SYNC record. ``STATUS.SNAPSHOT_VALID`` is the
search's snapshot valid flag. Writes with byte strobes land on byte
enables of the flops, so no multiplexer reads the old word of an argument or
descriptor register back to merge it.

Command path
~~~~~~~~~~~~

A push copies the opcode and the six argument words into a 16-entry queue
(``ppy_host_cmd_queue``, a ``ppy_ram_1r1w`` of 16 × 216 bits) and assigns
the command ID. The queue is below the wrapper's macro limit, but in flops
its storage and read multiplexer were the largest part of the host, so
``ppy_host`` sets the queue's ``ENTRY_MACROS`` parameter and the entries go
on macros (see RAMs and macro mapping). ``make synth-unit UNIT=ppy_host
UNIT_CHANNELS=8 UNIT_LANES=64`` maps the host to 43,434 cells with the
queue in flops and to 24,418 with it on macros. The queue built on its own, as its formal
harness builds it, keeps the entries in flops. The dispatcher (``ppy_host_dispatch``)
takes one command at a time through ``DISPATCH_FETCH`` and then
``DISPATCH_SEND_MGR``, ``DISPATCH_SEND_SEARCH`` or ``DISPATCH_SEND_ACK``.
It makes only the checks that belong to the host and answers failed
commands itself:

.. list-table::
   :header-rows: 1

   * - Opcode
     - Host checks
     - Sent to
   * - TRK
     - channel range, descriptor
     - channel manager
   * - RECFG, STOP, SYNC
     - channel range
     - channel manager
   * - LATCH
     - none
     - channel manager
   * - ACQ, ABORT
     - none
     - search
   * - any other opcode
     - none
     - answered ``BAD_OPCODE`` by the dispatcher

The search takes the next command as soon as it has decided the one before
(Search, Commands), whatever it is running, so an ACQ never holds a tracking
command behind it for long. With the command in the dispatcher, 17 pushes
are taken before the first refusal.

Acknowledgments from the manager, the search and the dispatcher are turned
into ACK records by ``ppy_host_ack``, which serves waiting inputs round
robin, at most one every second clock. No input waits on another, so a
dispatcher held on the command port of a destination cannot block the
acknowledgments of that destination.

Record path
~~~~~~~~~~~

``ppy_host_record_fifo`` serves six record sources round robin, one record
a clock, and each stored record takes the next sequence number. The grant
is chosen a clock ahead, so no source's ready depends on another source's
valid.

.. list-table::
   :header-rows: 1

   * - Order
     - Source
     - Records
   * - 0
     - ACK former
     - ACK
   * - 1
     - channel manager
     - SWAP
   * - 2
     - correlator
     - LATCH
   * - 3
     - loops
     - DUMP, UPDATE
   * - 4
     - search
     - ACQ
   * - 5
     - sync
     - SYNC

A record that finds the FIFO full is taken from its source and dropped.
Drops are counted, and the first free entry after a drop goes to an
OVERFLOW record ahead of all sources. The FIFO holds 64 records as eight
banks, one per beat, and the writer reads a record beat by beat. Each bank
is a ``ppy_ram_1r1w`` of 128 × 64 of which only the lower half is used. A
bank of exactly 64 words would be 4,096 bits, which the wrapper builds from
flops, and doubling the depth puts each bank on one register-file macro
instead (see RAMs and macro mapping).

``ppy_host_ring_writer`` launches a burst when the ring has room and the
FIFO has a record, with up to four bursts outstanding. Each of the eight
beats goes from the FIFO banks through a two-entry skid buffer, and W does not
wait on a RAM read once the slave is ready. ``RING_DONE`` moves only on
OKAY responses, which come back in order on ID 0. The ring level and slot
address are registered and lag their inputs by up to two clocks, so a
2-clock settle count keeps launches off until they have caught up. An error
response stops launches, lets the bursts already issued finish, counts
them as dropped and rewinds the ring index to ``RING_DONE``.

Checks
~~~~~~

``ppy_host_checker`` holds that nothing is ready or valid in reset, slave
responses and master requests hold until taken, ``wlast`` comes exactly on
the eighth beat, at most four bursts are outstanding, the queue and FIFO
stay within their depths, each command leaves the dispatcher once and in
push order, only ACQ and ABORT go to the search, the manager acknowledges
only a command it holds and each once, the search never acknowledges more
commands than it was given, and each acknowledgment taken becomes one ACK
record.

``make test-host`` runs 13 tests on each of three seeds, and all 39 pass.

Interfaces between units
------------------------

Signal names follow source_destination_meaning. All interfaces are on
``core_clk``. "Fixed" means the receiver cannot refuse, and the timing rule
says what the sender guarantees instead.

Every path between two units starts or ends at a register on the unit
boundary, so the budgets of the two units add up to at most one period and
each unit can be timed alone with its whole period. A unit drives its
outputs from registers, readies included, and then the receiver may put any
logic behind them. The outputs below are the exceptions. Each one is taken
by its receiver straight into a register, with at most a load-enable
multiplexer in front, so the logic on the receiving side stays out of the
path.

.. list-table::
   :header-rows: 1

   * - Output
     - Driven by
     - Receiver
   * - ``code_search_read_data``, ``code_sync_read_data``
     - the code table RAM's output select (the sync word forced to zero past the table)
     - a word register of the search replica or of the sync engine
   * - ``host_mgr_cmd_valid``, ``host_search_cmd_valid``
     - a decode of the dispatcher state
     - the command register of the channel manager or the search
   * - ``mgr_host_cmd_ready``
     - a decode of the executor state
     - the dispatcher state register
   * - ``mgr_host_record_valid``, ``mgr_host_record``
     - the SWAP record FIFO's count and head entry
     - the host record FIFO's grant and bank write
   * - ``mgr_search_lookup_valid``
     - a decode of the executor state and opcode
     - the search result table's lookup register

Inputs that reach a RAM address or a wide compare through logic must come
from registers of the sender. These are the code table read requests of
the search and the sync (valid and address), the host's table writes and
the manager's slot struct read by the correlator.

Ingress to correlator
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``ingress_corr_block_valid``, ``ingress_corr_block``
     - one-clock pulse per block with index, buffer and gap flag
   * - ``corr_ingress_read_en``, ``corr_ingress_read_buffer``, ``corr_ingress_read_addr``
     - read of one 64-bit word of a buffer
   * - ``ingress_corr_read_data``
     - the word, from a register two clocks after the read

Flow control is fixed in both directions. The correlator must finish with a
buffer within one block period, and it reads only the buffer announced
last.

Ingress and search
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``search_ingress_capture_start``, ``search_ingress_capture_cfg``
     - capture request with samples, decimation, IF word and threshold, held stable during the capture
   * - ``search_ingress_capture_abort``
     - stops an armed or running capture at once
   * - ``ingress_search_capture_started``, ``ingress_search_capture_s0``
     - the capture began at the block start S0
   * - ``ingress_search_snap_valid``, ``ingress_search_snap_data``
     - one snapshot word, valid only
   * - ``ingress_search_capture_done``, ``ingress_search_capture_aborted``
     - the capture ended normally or by a front-end reset or gap
   * - ``ingress_search_gap``
     - a sample gap or front-end reset was seen

Flow control is valid only. Snapshot words come at most one per 16 × D
input samples, and the search must take each one.

Correlator and code memory
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``corr_code_prime_valid``, ``corr_code_prime``
     - code settings, chip and secondary index of the next slot, for the idle streamer set
   * - ``corr_code_group_valid``, ``corr_code_group_start``, ``corr_code_group``
     - chip, fraction bits, mask index, secondary indices, wrap mask, and the secondary wipe and polarity after the group's epoch, with start marking a slot's first group
   * - ``code_corr_replica_valid``, ``code_corr_replica``
     - eight replica bits, ``CODE_LATENCY`` (3) clocks after their group

Flow control is fixed. A slot start must come at least
``PRIME_LEAD_CLOCKS`` (8) clocks after its prime, and the correlator
gives 9. The code memory does not stall a group.

Correlator and channel manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``corr_mgr_block_valid``, ``corr_mgr_block``
     - a new block, one clock before its first slot read
   * - ``corr_mgr_slot_read``, ``corr_mgr_slot_channel``
     - slot read, answered by ``mgr_corr_slot`` in the next clock
   * - ``mgr_corr_slot``
     - ``chan_slot_t``: enable, task, init fields, active and shadow settings, shadow version and condition, sync restart mark and secondary advance, NCO words, latch fields
   * - ``corr_mgr_slot_busy``, ``corr_mgr_slot_busy_channel``
     - the busy window of the channel, slot time 0 to 15
   * - ``corr_mgr_swap_valid``, ``corr_mgr_swap``
     - a shadow swap was decided: channel, new generation, epoch time, shadow version

Flow control is fixed. The manager must not change the slot fields of a channel
from its read to the end of its busy window. A swap report always falls
inside the busy window. The slot read and busy signals are registers of the
correlator's schedule, and ``mgr_corr_slot`` is a register of the manager.

Correlator to loops
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``corr_loops_dump_valid``, ``loops_corr_dump_ready``, ``corr_loops_dump``
     - ``dump_t``: five complex sums, NCO words, loop settings, next interval length, early spacing, carrier ratio, flags, epoch time, generation, task, channel

Flow control is valid and ready. The loops are ready whenever their FIFO of
``NUM_CHANNELS`` entries has room, which it always has because at most one
dump per channel arrives per block and the loops finish each within 10,000
clocks.

Correlator to sync
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``corr_sync_prompt_valid``, ``corr_sync_prompt``
     - ``epoch_prompt_t``: prompt I of the code period just ended, epoch time, generation, task, channel

Flow control is valid only, at most one prompt per channel per block. The
sync looks every prompt up in its job table in the next clock and cannot
refuse one.

Loops to channel manager
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``loops_mgr_update_valid``, ``mgr_loops_update_ready``, ``loops_mgr_update``
     - ``nco_update_t``: carrier and code words, dump block, task, channel

Flow control is valid and ready, and the ready is a register. The manager
takes an update into a holding register whenever that register is empty,
so it takes at most one update every second clock. The held update is
written in the next clock unless its channel is protected or a TRK is
landing, and then it waits. Its task number is compared when it is
written. An update from a dump of block *b* must be written before the
channel's slot read of block *b* + 1, so the loops must offer it at least
two clocks before that read.

Channel manager and sync
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``mgr_sync_job_valid``, ``sync_mgr_job_ready``, ``mgr_sync_job``
     - ``sync_job_t``: start or cancel a channel's job with its task, start generation, slot, length and K
   * - ``sync_mgr_long_busy``
     - the spare regions hold a long job
   * - ``sync_mgr_result_valid``, ``mgr_sync_result_ready``, ``sync_mgr_result``
     - ``sync_result_t``: channel, task, delay, polarity, peak and second peak

Flow control is valid and ready. The sync is ready for jobs, and the
manager for results, in every clock from the second clock after reset. A
job is sent only after the swap report of its restart, and a cancel is
sent ahead of any later job of the channel.

Sync and search to code memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``sync_code_read_valid``, ``code_sync_read_ready``, ``sync_code_read_addr``
     - read of one secondary word
   * - ``code_sync_read_data_valid``, ``code_sync_read_data``
     - the word, one clock after the accept
   * - ``search_code_read_valid``, ``code_search_read_ready``, ``search_code_read_addr``
     - read of one primary word
   * - ``code_search_read_data_valid``, ``code_search_read_data``
     - the word, one clock after the accept

Flow control is valid and ready, with ready meaning the grant. A request
holds its address until granted. Both readies are registers of the code
memory, and the valids and addresses must be registers of the search and
the sync, because they drive the table's address pins through the
arbiter. The word comes from the RAM's output select, so the reader must
take it into a register with at most a load-enable multiplexer in front.

Host and channel manager
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``host_mgr_cmd_valid``, ``mgr_host_cmd_ready``, ``host_mgr_cmd``
     - ``cmd_t``: command ID, opcode, six argument words and the named descriptor
   * - ``mgr_host_ack_valid``, ``host_mgr_ack_ready``, ``mgr_host_ack``
     - ``ack_t``: one per command, with status, channel, generation, detail and start block

Flow control is valid and ready. The manager holds one command at a time,
and its acknowledgment does not wait on a new command. The host's
acknowledgment ready is a register. The host picks the acknowledgment to
take a clock ahead, from the valids of the clock before, so a waiting
acknowledgment must hold its valid and value until it is taken.

Host and search
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``host_search_cmd_valid``, ``search_host_cmd_ready``, ``host_search_cmd``
     - ``cmd_t`` of an ACQ or ABORT
   * - ``search_host_ack_valid``, ``host_search_ack_ready``, ``search_host_ack``
     - ``ack_t``, one per command, for an ACQ once its outcome is known
   * - ``host_search_threshold``
     - snapshot requantization threshold from ``SNAP_THRESHOLD``
   * - ``search_host_snapshot_valid``, ``search_host_acq_done``
     - snapshot state for ``STATUS`` and the ``ACQ_DONE`` event

Flow control is valid and ready. The search takes one command at a time and
only while its acknowledgment FIFO has room, so the dispatcher waits while
the search checks the command before. ``search_host_acq_done`` is a
one-clock pulse in the clock the REC_ACQ record is first presented.

Channel manager and search
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``mgr_search_lookup_valid``, ``mgr_search_lookup_tag``, ``mgr_search_lookup_peak``
     - lookup of one peak of a result by ACQ tag, for TRK with from_acq
   * - ``search_mgr_lookup_valid``, ``search_mgr_lookup_found``, ``search_mgr_lookup``
     - the answer one clock later, with ``acq_handoff_t`` (reference time, code slot and length, descriptor, chip, fraction, Doppler word)

Flow control is fixed. A lookup is always answered, and found is low for a
missing tag or an invalid peak. The answer holds only in the clock of
``search_mgr_lookup_valid``. The manager makes one lookup at a time, in
``EX_DECODE`` of a TRK with from_acq.

Records to the host
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Source
     - Signals
     - Records
   * - channel manager
     - ``mgr_host_record_valid``, ``host_mgr_record_ready``, ``mgr_host_record``
     - SWAP
   * - correlator
     - ``corr_host_record_valid``, ``host_corr_record_ready``, ``corr_host_record``
     - LATCH
   * - loops
     - ``loops_host_record_valid``, ``host_loops_record_ready``, ``loops_host_record``
     - DUMP, UPDATE
   * - sync
     - ``sync_host_record_valid``, ``host_sync_record_ready``, ``sync_host_record``
     - SYNC
   * - search
     - ``search_host_record_valid``, ``host_search_record_ready``, ``search_host_record``
     - ACQ

A record is a ``record_t`` of 512 bits, one ring slot. The source fills
everything but the sequence number. Flow control is valid and ready, and a
waiting record holds its value. The host takes a record in each clock it
is granted, also when the FIFO is full (the record is then dropped and
counted). No source is held up by a full ring. The grant is chosen a clock
ahead, and each source's ready is a register.

Host to code memory and to the units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``host_code_write_valid``, ``code_host_write_ready``, ``host_code_write``
     - one 64-bit table word with its address and table select
   * - ``host_cfg``
     - 2-bit sample mode, UPDATE record enable, BOC mask and snapshot threshold
   * - ``ingress_host_sample_time``
     - sample time of the next sample, for record headers and ``SAMPLE_TIME``

Table writes are valid and ready with the lowest priority at the code
memory. ``host_cfg`` is a set of registers with no handshake, and a change
takes effect wherever the receiving unit next reads it. The code memory
reads the BOC mask for each group, and a mask change reaches all TMBOC
channels from its next group on.

RAMs and macro mapping
----------------------

All RAMs are ``ppy_ram_1p`` or ``ppy_ram_1r1w`` instances. In simulation
both are behavioural. In synthesis a RAM of more than 4,096 bits is tiled
from the ASAP7 fakeram macros (one-port) or fakeregfile macros (two-port),
and a smaller one stays in flops. The wrapper picks the macro that minimizes
the tile count times the macro's bits plus 4,096, so a small RAM is not
split into many narrow macros. As an example, the primary table of 8,192 ×
64 costs 32 × (16,384 + 4,096) with ``fakeram_256x64`` against 8 × (79,872 +
4,096) with ``fakeram7_2048x39`` and takes 32 of the former.

The table applies that rule to the RAMs in the RTL at the product size
(48 channels, 512 lanes) and the layout size (8 channels, 64 lanes). Widths
come from the RTL structs, and tiling is rows × columns.

.. list-table::
   :header-rows: 1

   * - Instance
     - Kind
     - Product size
     - Tiling
     - Layout size
     - Tiling
   * - ingress block buffers (two)
     - 1R1W
     - 128 × 64
     - 1 ``fakeregfile_128x64`` each
     - 128 × 64
     - 1 ``fakeregfile_128x64`` each
   * - code memory primary table
     - 1P
     - 8,192 × 64
     - 32 × 1 ``fakeram_256x64``
     - 8,192 × 64
     - 32 × 1 ``fakeram_256x64``
   * - code memory secondary table
     - 1P
     - 1,536 × 64
     - 6 × 1 ``fakeram_256x64``
     - 1,536 × 64
     - 6 × 1 ``fakeram_256x64``
   * - correlator context
     - 1R1W
     - 48 × 611
     - 1 × 10 ``fakeregfile_64x64``
     - 8 × 611
     - 1 × 14 ``fakeregfile_32x46``
   * - loops dump FIFO
     - 1R1W
     - 48 × 565
     - 1 × 9 ``fakeregfile_64x64``
     - 8 × 565
     - 1 × 13 ``fakeregfile_32x46``
   * - loops filter state
     - 1P
     - 48 × 265
     - 1 × 2 ``fakeram7_64x256``
     - 8 × 265
     - flops
   * - channel manager task entries
     - 1R1W
     - 48 × 131
     - 1 × 3 ``fakeregfile_64x64``
     - 8 × 131
     - 1 × 3 ``fakeregfile_32x46``
   * - channel manager settings banks
     - 1R1W
     - 96 × 65
     - 1 × 2 ``fakeregfile_128x64``
     - 16 × 65
     - 1 × 2 ``fakeregfile_32x46``
   * - channel manager NCO words
     - 1R1W
     - 48 × 64
     - 1 ``fakeregfile_64x64``
     - 8 × 64
     - 1 ``fakeregfile_64x64``
   * - channel manager follow-on settings
     - 1R1W
     - 48 × 55
     - 1 ``fakeregfile_64x64``
     - 8 × 55
     - 1 ``fakeregfile_64x64``
   * - sync accumulation pool
     - 1P
     - 8,192 × 19
     - 4 × 1 ``fakeram7_2048x39``
     - 3,072 × 19
     - 12 × 1 ``fakeram7_256x32``
   * - sync start times
     - 1R1W
     - 48 × 48
     - flops
     - 8 × 48
     - flops
   * - search snapshot bank halves (eight)
     - 1P
     - 4,096 × 32
     - 2 × 1 ``fakeram7_2048x39`` each
     - 4,096 × 32
     - 2 × 1 ``fakeram7_2048x39`` each
   * - search power banks (two)
     - 1R1W
     - 512 × 32
     - 4 × 1 ``fakeregfile_128x64`` each
     - 64 × 32
     - 1 ``fakeregfile_64x64`` each
   * - search ACQ queue
     - 1R1W
     - 4 × 418
     - 1 × 10 ``fakeregfile_32x46``
     - 4 × 418
     - 1 × 10 ``fakeregfile_32x46``
   * - search acknowledgment FIFO
     - 1R1W
     - 8 × 48
     - 1 ``fakeregfile_64x64``
     - 8 × 48
     - 1 ``fakeregfile_64x64``
   * - search handoff store
     - 1R1W
     - 20 × 151
     - 1 × 4 ``fakeregfile_32x46``
     - 20 × 151
     - 1 × 4 ``fakeregfile_32x46``
   * - host command queue
     - 1R1W
     - 16 × 216
     - 1 × 5 ``fakeregfile_32x46``
     - 16 × 216
     - 1 × 5 ``fakeregfile_32x46``
   * - host record FIFO banks (eight)
     - 1R1W
     - 128 × 64
     - 1 ``fakeregfile_128x64`` each
     - 128 × 64
     - 1 ``fakeregfile_128x64`` each

The host record FIFO banks are built twice as deep as the FIFO needs. At 64
words a bank would be exactly 4,096 bits, which is not above the limit, and
the eight banks (32 kbit) would be flops. The four channel manager RAMs and
the host command queue set the wrapper's ``SMALL_MACROS`` parameter, which
maps a RAM to macros whatever its size, because each is read one entry at a
time and its flops and read multiplexer cost more cells than the tiles. The
search ACQ queue, acknowledgment FIFO, power banks and handoff store set it
for the same reason. The snapshot is split into four banks so that no
address net of the RAM reaches more than four macros. Each bank keeps the
low and high eight samples of a word in two halves of 32 bits, which take
the deep ``fakeram7_2048x39`` and leave a read multiplexer of 16 macros of
32 bits instead of 64 macros of 64 bits. A replay read enables only the half
that holds its sample. At the layout size the correlator context and the loops dump FIFO
take more macros than at the product size, because 8-word RAMs of that
width fit the 32-word macro poorly. The search result tags, the sync job
table and the channel manager control state are flops at both sizes.

The tile branch of both wrappers also runs in simulation. Defining
``PPY_RAM_TILES`` selects it outside synthesis, and ``dv/unit/ram`` holds
cycle models of the eighteen tiles, written from the pin lists and timing
arcs of the platform's LEF and Liberty views. A tile launches its read data
at the clock edge that samples a read and keeps it for one clock. The views
give no read data for a one-port write cycle, no hold over idle clocks and
no result for a read and a write of one address at one edge, so the models
return random bits in all three cases. That is why both wrappers leave the
read data of those cycles undefined, and every client must use read data
only in the clock after its read. The models do not carry the tiles' delays
(0.218 ns from clock to output, 0.050 ns setup and hold), because the unit
testbenches run a clock of a few picoseconds, and those arcs are checked by
the timing runs.

``make test-ram-wrappers`` drives random reads and writes through six
wrappers whose shapes split in depth and in width and pad the last column
(for example 300 × 70 on 3 × 2 ``fakeram7_128x64``), and compares every read
with a reference array. ``make test-ram-tiles`` runs it and then the
ingress, code memory, loops, correlator, channel manager, secondary sync,
host and search unit tests with the tile branch in place of the flop arrays.
Each of those runs must pass and must have read and written at least one
tile.

Timing approach
---------------

The core clock period is 2.444 ns. We budget 1.1 ns for a 32-bit add and
1.5 ns for a 16 × 16 multiply at the slow ASAP7 corner, so the RTL holds
each pipeline stage to at most one wide add or one 16 × 16 product. This is
a design rule for the RTL, not a result. Synthesis and timing results are
reported separately, and this document claims no timing closure.

The places where the rule shapes the design:

.. list-table::
   :header-rows: 1

   * - Where
     - How the rule is met
   * - code NCO base loop (``ppy_corr_code_nco``)
     - the wrap compare uses advance minus len, precomputed at slot setup, and the 32-bit fraction carry only selects among four prepared chip values
   * - NCO per-sample steps (``ppy_corr_setup``)
     - *n* × word for *n* = 1 to 8 with one add or subtract of shifted words each, formed once per slot
   * - carrier NCO (``ppy_corr_carrier_nco``)
     - the cycle count takes the carry of the phase add one clock later
   * - correlator MAC (``ppy_corr_mac``)
     - sign flip and the first pair add in one stage, the 14-bit tree in the next and the 32-bit accumulate in a third
   * - epoch scout (``ppy_corr_setup``)
     - one 43-bit trial add per clock over ten clocks instead of a divide
   * - streamer addresses (``ppy_code_streamer``)
     - both candidate addresses are summed ahead of the request select
   * - loops engine (``ppy_loop_engine``)
     - 17 × 17 products only, with the 32 × 32 product of the code loop aiding split into four partial products that the program adds
   * - CORDIC (``ppy_loop_cordic``)
     - one iteration a stage, 16 stages
   * - TRK arithmetic (``ppy_chan_mgr_trk``)
     - serial shift-add multiply, one 34-bit add a clock, and restoring reducers for the modulo instead of a divide
   * - channel manager checks
     - the length, tcoh and bandwidth products over a 4-stage pipeline, one product deep a stage
   * - channel manager slot server (``ppy_chan_mgr_store``)
     - the slot struct is formed from a prefetch buffer and flops, so no RAM read lies between the slot read and the answer
   * - channel manager wipe writer (``ppy_chan_mgr_sync``)
     - the channel pick and the follow-on RAM read come one clock before the slot test, which keeps the correlator's slot decode off the RAM address path
   * - sync engine (``ppy_sec_sync_engine``)
     - pool read, lane add and peak compare in separate stages
   * - search power unit (``ppy_search_power``)
     - scale, square, sum and accumulate in four stages, one 16 × 16 square per component in its stage
   * - search command check (``ppy_search_command``)
     - one 32 × 8 product a clock, registered and then added on a 40-bit accumulator, and the range tests in the clock after each value
   * - search setup and post-passes (``ppy_search_sequencer``, ``ppy_search_post``)
     - one serial multiplier each, eight bits of the operand a clock, with the partial product registered before the add, and phase reduction modulo len by one add or subtract a clock
   * - search snapshot (``ppy_search_snapshot``)
     - capture words registered before the write, and four banks with their own address select
   * - search replica streams (``ppy_search_replica``)
     - the next fraction and its carry kept in registers, so the chip step does not wait for the fraction add
   * - search peak scanner (``ppy_search_peaks``)
     - the sideband sum and the neighbour compares in separate clocks, and the list update over two clocks
   * - search broadcast (``ppy_search_lanes``)
     - wiped sample and its triple, replica codes and pass markers registered together once per segment (32 lanes at 512 lanes), then one 27-bit add a lane

Nothing in the RTL divides a signal. A modulo is always a compare and subtract
against a constant or a per-slot length (the mask index modulo 33, the chip
against len, the secondary index against its length), or it is serial
(TRK).
