Popayan-BB interface specification
==================================

Popayan-BB is a GNSS acquisition and tracking engine for one frequency band.
It takes complex samples from an RF front end, correlates them for up to
``NUM_CHANNELS`` tracking channels, closes the carrier and code loops in
hardware, and writes every result as a 64-byte record into a ring in DRAM.
Firmware controls it through AXI4-Lite registers and a command queue. This
document says what is seen at the ports and registers, exactly enough to build
a reference model from it. Where two requests can meet on one address or
resource, it gives the outcome or says that the order is free.

The block has two parameters. ``NUM_CHANNELS`` is 48 in the product and 8 in
the layout build. ``NUM_LANES`` is 512 in the product and 64 in the layout
build. Memory sizes do not depend on them.

Ports
-----

Every port is synchronous to ``core_clk`` except the front-end group.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fe_clk``
     - in
     - 1
     - front-end sample clock, 40.92 MHz
   * - ``fe_rst_n``
     - in
     - 1
     - front-end reset, active low, asserted asynchronously
   * - ``fe_valid``
     - in
     - 1
     - a sample is present on ``fe_i`` and ``fe_q``
   * - ``fe_i``, ``fe_q``
     - in
     - 4 each
     - sample codes, sign-magnitude (see Samples)
   * - ``core_clk``
     - in
     - 1
     - core clock, 409.2 MHz
   * - ``core_rst_n``
     - in
     - 1
     - core reset, active low, asserted asynchronously; ARESETn of both AXI ports
   * - ``s_axil_*``
     - slave
     - 16-bit address, 32-bit data
     - AXI4-Lite register port (AW, W, B, AR, R channels, ``*prot`` ignored)
   * - ``m_axi_aw*``
     - master
     - 40-bit address, ID 4 bits
     - AXI4 write address: ``awid`` is always 0, ``awlen`` 7, ``awsize`` 3, ``awburst`` INCR, ``awcache`` 4'b0011, ``awprot`` 3'b000
   * - ``m_axi_w*``
     - master
     - 64-bit data
     - ``wstrb`` all ones, ``wlast`` on the eighth beat
   * - ``m_axi_b*``
     - master
     - ID 4 bits, resp 2 bits
     - write response
   * - ``irq``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS & IRQ_MASK`` is non-zero

There are no read channels on the master port.

Samples
-------

The front end presents one complex sample per ``fe_clk`` cycle in which
``fe_valid`` is high. Each component is a sign-magnitude code. In 4-bit mode
``fe_i[3]`` is the sign *s* and ``fe_i[2:0]`` the magnitude *m*. In 2-bit mode
(``CTRL.TWO_BIT``) ``fe_i[1]`` is the sign and ``fe_i[0]`` the magnitude, and
``fe_i[3:2]`` are ignored. The sample level is (1 - 2\ *s*)(2\ *m* + 1), so
4-bit samples take the odd levels -15 to 15 and 2-bit samples -3 to 3.
``fe_q`` is coded in the same way.

Sample time and blocks
~~~~~~~~~~~~~~~~~~~~~~

The core numbers the samples it receives with a 48-bit sample time that
starts at 0 after a core reset. The samples form blocks of 1,024. Block *b*
holds sample times 1,024\ *b* to 1,024\ *b* + 1,023, and every per-block
rule below (NCO updates, latch, channel start) refers to this numbering. One
block lasts 25 us, or 10,240 core clocks.

A sample that the core could not take is dropped at the front end, and the
next sample that does arrive is marked with a gap. Dropped samples take no
sample time. A block that contains a gap, or follows a front-end reset, is
a gap block. Every task that runs in a gap block, including one that starts
there, sets the ``GAP`` flag on its first dump in or after that block. The
flag belongs to the task, so after a TRK that re-tasks the channel before
that dump no dump carries it, unless the new task also runs in a gap block.
After a core reset the first block is a gap block when samples were dropped
while the core was in reset.

Block schedule
~~~~~~~~~~~~~~

Every block runs the same fixed schedule on ``core_clk``. We count clocks
from clock 0, the clock in which the ingress takes the block's last sample
(sample time 1,024\ *b* + 1,023) from its FIFO. The FIFO's write pointer
reaches the core through two synchronizer flops, and the core takes a
sample in the clock after the pointer shows it. While the FIFO holds no
older sample, a sample written at an ``fe_clk`` edge is therefore taken at
the third ``core_clk`` edge after it, or at the fourth when the two edges
coincide. In silicon a synchronizer that resolves late adds one clock. The take of one sample therefore moves
against its ``fe_clk`` edge by at most two clocks from one sample to the
next. After a core reset, or while older samples wait, the delay is longer
and is not fixed.

.. list-table::
   :header-rows: 1

   * - Event
     - Clock
   * - block *b* announced to the correlator
     - 1
   * - the channel manager sees block *b* start
     - 2
   * - slot *c* starts with the read of channel *c* (slot time 0)
     - 3 + 136\ *c*
   * - channel *c* held (no command, wipe or update written)
     - 3 + 136\ *c* to 3 + 136\ *c* + 15
   * - swap report of channel *c* presented to the manager
     - 3 + 136\ *c* + 15
   * - first clock whose command checks see that swap
     - 3 + 136\ *c* + 16

The channel-state checks of a command (``BAD_STATE``, ``SYNC_TCOH``,
``NOT_WIPED``, ``BUSY``, ``OK_REPLACED``) and its effect on the channel are
made together in one clock, the manager's commit clock. That clock never
falls in the held window of the command's channel, so a command committed
in clock 3 + 136\ *c* + 16 or later of block *b* sees any swap of that
block, and one committed earlier sees none. A RECFG also does not commit
in a clock in which a TRK lands, and STOP and TRK wait while a sync cancel
is still to be sent. A sync result is taken in the clock it is presented,
and a RECFG or SYNC of that channel committed from the next clock on is
``BUSY`` until the wipe swap. The wipe shadow is written at the earliest
two clocks after the result and never in the held window.

Before the commit a command passes the host's queue and dispatcher, which
makes the checks that need no channel state (``BAD_OPCODE``,
``BAD_CHANNEL``, ``BAD_DESCRIPTOR``) and acknowledges a command that fails
them itself. The delay from the CMD_PUSH write response to the commit
depends on the commands ahead in the queue, on the manager's checks (39
clocks for TRK, RECFG and SYNC, and the TRK arithmetic for a TRK), on the
held window and on the landing of an earlier TRK. An accepted TRK lands
when its settings are written into the channel. On an idle channel that is
the first clock after the commit in which the channel is not held, and on a
running channel it is after the held window of the channel's slot in the
block before the start block. Until the previous accepted TRK has landed
the manager takes no TRK and no RECFG, SYNC or STOP of that TRK's channel.
The manager takes one command at a time and the dispatcher passes commands
on in order, so the waiting command also holds back the next command for
the manager and every command queued behind that one. Back-to-back TRKs
that re-task running channels therefore commit about one a block, and a
second TRK of a running channel re-tasks it only after the first task has
started. On a channel that was idle, a second TRK that the manager takes in
the block in which it took the first gets the same start block and replaces
the first task, which then never runs.

The ACK record carries the sample time read in the clock in which the host
takes the acknowledgment into its record register. If the ingress takes a
sample from its FIFO in that clock, this is the time of that sample, and
otherwise it is the time of the next sample the ingress takes. That clock
is at least 2 and at most 23 clocks after the commit clock while no
OVERFLOW record waits to be written. The 23 clocks arise when the manager's
previous acknowledgment was taken in the clock before the commit, an
acknowledgment of the search and one of the dispatcher are served first,
and each of the three records waits behind the five other record sources.
After a drop the OVERFLOW record is written ahead of every source, and it
can hold the acknowledgment back beyond 23 clocks.

Tracking channels
-----------------

A channel tracks one signal. It is started by TRK, changed by RECFG, stopped
by STOP and measured by LATCH. Each channel has a state (idle, tracking,
syncing), active settings, at most one pending shadow setting, a 16-bit
generation and an 8-bit task number. Every record a channel produces carries
the generation in force for it.

The generation increments on TRK, on STOP and on every swap of shadow
settings. The task number increments on TRK and STOP only. Loop updates and
sync results are matched to the channel by task number, so a swap does not
discard them. Both counters start at 0 after a core reset and wrap.

Per-sample arithmetic
~~~~~~~~~~~~~~~~~~~~~

This section defines the correlator sums bit-exactly. Sample *k* of a
channel has carrier phase φ\ :sub:`k` (32 bits, cycles × 2\ :sup:`32`), a
32-bit carrier cycle count, a code chip index c\ :sub:`k` (0 to len - 1), a
32-bit chip fraction f\ :sub:`k`, a mask index m\ :sub:`k` (0 to 32) and a
secondary index s\ :sub:`k`. The step from sample *k* to *k* + 1 uses the
carrier and code words in force at sample *k*, so the first sample of a
block is reached with the previous block's words.

Carrier. The 64-bit value {cycle count, φ} is increased by the sign-extended
carrier frequency word once per sample. The wipe-off table is indexed by
i = φ\ :sub:`k`\ [31:27]::

  cos_table = 16 15 14 12 10 8 5 2 -2 -5 -8 -10 -12 -14 -15 -16
              -16 -15 -14 -12 -10 -8 -5 -2 2 5 8 10 12 14 15 16
  sin_table = 2 5 8 10 12 14 15 16 16 15 14 12 10 8 5 2
              -2 -5 -8 -10 -12 -14 -15 -16 -16 -15 -14 -12 -10 -8 -5 -2

(round(16 cos(2π(i + 0.5)/32)) and the same for sin). With sample levels
I and Q, the wiped sample is

  wI = I · cos_table[i] + Q · sin_table[i]

  wQ = Q · cos_table[i] - I · sin_table[i]

Code. The code rate word is unsigned and below 2\ :sup:`31`. Once per sample
f is increased by the rate. On a carry the chip index increments, the mask
index increments modulo 33, and when the chip index reaches len it returns
to 0. A sample whose chip index returned to 0 in this step is a code epoch. The
first sample of a channel is never an epoch, even at chip 0.
At a code epoch the mask index is 0 and the secondary index increments,
returning to 0 at the secondary length. A code epoch at which the secondary
index returns to 0 is a secondary epoch. The secondary index is meaningful
only once the secondary code is wiped. At the epoch of a swap whose shadow
carries the restart mark or the secondary-epoch condition, the index becomes
0 instead, and from there it counts modulo the shadow's secondary length (see
Secondary code synchronization).

Replica. A code bit *b* means the chip value 1 - 2\ *b*. The prompt replica
bit of sample *k* is

  r\ :sub:`k` = code[c\ :sub:`k`] xor sub\ :sub:`k` xor (wipe and (sec[s\ :sub:`k`] xor polarity))

where code[] is the primary table starting at bit slot × 2,048 and sec[] the
secondary table starting at bit sec_slot × 128. The subcarrier bit sub is 0
for BPSK. For BOC(1,1) it is f\ :sub:`k`\ [31]. For the TMBOC pilot it is
f\ :sub:`k`\ [31] when bit m\ :sub:`k` of ``BOC_MASK`` is 0 and bit 0 of
(12 × f\ :sub:`k`\ [31:24]) >> 8 when it is 1. The replica bit is formed
with the secondary code, wipe and polarity in force at its own sample, so a
wipe that starts at a swap applies from the swap epoch's sample on. For
example, with a wipe swap at sample 3 of a block, samples 0 to 2 take the old
settings and samples 3 onwards the new ones.

Taps. The five taps very early, early, prompt, late and very late use
r\ :sub:`k+d2`, r\ :sub:`k+d1`, r\ :sub:`k`, r\ :sub:`k-d1` and
r\ :sub:`k-d2`, where d1 (early spacing) and d2 (very-early spacing) are
whole samples, 0 ≤ d1 ≤ d2 ≤ 31. Each tap adds (1 - 2r) · wI to its I sum
and (1 - 2r) · wQ to its Q sum. Sums are 32-bit two's complement.

Replica at block edges. The replica of block *b* is generated with the NCO
words of block *b*. The early and very-early taps of the last samples of a
block need replica samples up to 31 samples into block *b* + 1. These are
extrapolated with block *b*'s words and with the settings in force at the
block's last sample. The late taps at the start of block *b* use the replica
samples of block *b* - 1 as that block generated them. When a channel starts,
the 31 replica bits before its first sample are taken as 0 (chip value +1).

Coherent intervals and dumps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel starts at the first sample of its start block with the code state
computed by TRK, carrier phase 0 and cycle count 0. Samples before its first
code epoch are not accumulated. From that epoch on, samples are summed in
coherent intervals of ``tcoh`` code periods. The interval closes at the
epoch that ends its last period. The dump holds the five complex sums of all
samples from the epoch that opened the interval up to the sample before the
closing epoch, and its sample time is the closing epoch's. The next interval
opens at the same epoch.

A dump carries the carrier frequency and code rate words in force at the
last sample of its interval. A swap at the first epoch of a channel, before
any interval has opened, writes no dump but still raises the generation and
writes the SWAP record. The flags and loop settings of a dump are those in
force before its closing epoch. The dump of a channel belongs to the block that
contains its closing epoch. A dump also carries the early spacing in force
for its interval and the length in samples of the interval that opens at its
closing epoch, which is the new settings' when a swap applies at that epoch,
so the loops can scale an update to the interval it will govern.

Every code epoch that closes a code period also sends the prompt I sum of
that period to the sync unit (``corr_sync_prompt``), for every running
channel, syncing or not. The prompt covers the same samples as the prompt
tap's I sum of a one-period interval, and it carries the epoch's sample
time, the channel's task number and the generation in force for the period
it sums. The prompt of the period that ends at a swap therefore carries the
old generation, and the next one the new generation.

NCO updates
~~~~~~~~~~~

The loops compute new carrier and code words from every dump. An update computed from a dump of block *b* takes effect at the
first sample of block *b* + 1 of that channel, exactly. Within a block the
words never change. An update whose task number is no longer the channel's
is dropped. After a TRK and until the first update, the channel runs at the
words that TRK computed.

Reconfiguration at an epoch
~~~~~~~~~~~~~~~~~~~~~~~~~~~

RECFG writes the channel's shadow settings with an epoch condition, either
the next code epoch or the next secondary epoch. The shadow applies at the
first qualifying epoch sample of a block whose processing starts after the
command was accepted by the channel. A second RECFG before the swap replaces
the first, and its acknowledgment says so (``OK_REPLACED``). Every accepted RECFG increments the channel's 4-bit shadow version, which
starts at 0 after a core reset and is not changed by TRK or STOP, so the
first RECFG writes version 1. The swap record names the version applied. A
RECFG accepted between a TRK and its start block applies to the new task.

At the swap epoch the running interval closes. If the epoch ends its last
period it is a normal dump, otherwise the dump carries the ``TRUNCATED``
flag and the loops ignore its sums. Either way it is the last record of the old
generation. The new settings (spacings, tcoh, bandwidths) apply from the
epoch sample on, the generation increments, and a new interval of the new
``tcoh`` opens at that epoch. The carrier and code NCOs are not touched by a
swap, so the carrier phase is continuous.

A secondary-epoch condition is rejected (``NOT_WIPED``) until the channel's
secondary code is wiped. While a channel syncs, RECFG may change spacings
and bandwidths but not tcoh (``SYNC_TCOH``).

Secondary code synchronization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SYNC hands a tracking channel to the sync unit and, once the unit has found
the secondary code phase, wipes the code and applies the follow-on settings.
It runs in three steps, each at an epoch of the channel.

1. Restart. The accepted SYNC writes the shadow as the active settings with
   the command's secondary slot and length, the code not wiped, and the
   restart mark, under the next-code-epoch condition. At that swap the
   secondary index of the period that opens is 0 and counts modulo the new
   length from there. It is an ordinary swap: the generation increments, a
   SWAP record names the current shadow version, and the channel is syncing
   from the acknowledgment on. The restart does not change the shadow
   version. A SYNC accepted between a TRK and its start block applies to the
   new task, so its restart comes at the first code epoch of that task.
2. Accumulation. When the swap report of the restart arrives, the manager
   sends the sync job with the channel's task number and the new generation.
   The job leaves the manager before the channel's next slot, which is
   earlier than the prompt of the restart period. The job's first prompt is
   the first one of its task that carries that generation, which is the
   prompt of the period that opened at the restart, so the prompt of epoch
   count *n* is the period with secondary index *n* mod Ns. Later prompts of
   the task count whatever their generation.
3. Wipe. A result whose task number is the channel's current one is applied
   by writing the shadow as the active settings with the code wiped, the
   result's polarity, the advance equal to the result's delay, and the
   follow-on tcoh and bandwidths, under the secondary-epoch condition. The
   qualifying epoch is the first code epoch at which (index + advance) mod Ns
   is 0, where index is the secondary index that the epoch would get without
   the advance. At that swap the index becomes 0, the new settings apply, and
   the channel returns to tracking. From then on a secondary epoch is an
   epoch at index 0, as usual. The spacings are those in force when the wipe
   is written, so a spacing change made by RECFG during the sync stays.

A slot streams one secondary code, the one in the active settings at the
slot's start, so a swap can change the wipe and polarity in mid-slot but
not which secondary code is wiped. No command sequence asks for that. RECFG
keeps the active code, the restart leaves the code unwiped, and the wipe
keeps the restart's slot and length. The correlator's checker asserts at
every swap that a shadow with the code wiped has the active secondary slot
and length (``a_wiped_swap_keeps_secondary``). The correlator unit test
(``make test-correlator``) runs random restarts, wipes and
reconfigurations of wiped channels through it, and the sync tests
(``tb-sync_l5q``, ``tb-sync_dr4``) run it at the top level.

SYNC carries no follow-on spacings, because ARG1 holds the secondary slot,
length and K. Its acknowledgment carries the channel and the generation in
force before the restart.

The manager takes every result in the clock it is presented
(``mgr_sync_result_ready`` is low only during reset and in the first clock
after it). A result is dropped unless its channel waits for the result of a
job that has been sent and its task number is the channel's current one.

The shadow is busy from the restart until its swap and from the result until
the wipe swap. A RECFG that passes its other checks while the restart or the
wipe is pending is rejected as ``BUSY``, so ``BUSY`` comes after
``NOT_WIPED`` and before ``OK_REPLACED``. A RECFG accepted between the
restart swap and the result may change spacings and bandwidths at a code
epoch (``SYNC_TCOH`` for a different tcoh, ``NOT_WIPED`` for the
secondary-epoch condition), and its swap raises the generation but does not
disturb the job, because the job counts prompts by task. The wipe is then
written once that RECFG's swap has happened. The carrier and code NCOs are
never stepped by any of the three steps.

STOP and TRK accepted on a syncing channel, in any of the three steps, end
the sync at once. The manager sends one job with ``cancel`` set for the
channel, ahead of any job it sends later, and drops every result that
arrives afterwards. A TRK cancels in this way at its acknowledgment, not at
its start block. When the restart swap has not happened yet, no job was
sent and the cancel has no effect in the sync unit.

A pending restart or wipe shadow is cancelled in the commit clock of the
STOP or TRK, just as a pending RECFG is, so its swap happens only when the
channel's slot read the shadow before that clock. For example, a TRK of
channel 4 committed in clock 150 of block *b* cancels a restart that would
have swapped at an epoch of block *b*, because the slot of channel 4 starts
in clock 547. Its acknowledgment carries the generation before the restart
plus one. A TRK committed in clock 563 or later of block *b* sees the
restart swap, and its acknowledgment carries the generation before the
restart plus two.

SYNC checks, in this order: channel below ``NUM_CHANNELS``
(``BAD_CHANNEL``), channel tracking and not syncing (``BAD_STATE``), active
tcoh of one code period (``SYNC_TCOH``), secondary length 2 to 1,800 and
slot × 128 + length at most 98,304 (``BAD_CODE``), K from 1 to 7
(``BAD_CODE``), follow-on tcoh (``BAD_TCOH``, with the channel's length and
descriptor), follow-on bandwidths against the follow-on tcoh
(``BAD_BANDWIDTH``), and then ``BUSY`` in two cases. The first is a RECFG
shadow still pending on the channel, which a SYNC does not replace. The
second is a length above 128 while the spare regions are held. The manager
holds them from the acknowledgment of a SYNC longer than 128 until its
result reaches the manager or its cancel is sent, and counts them held
whenever ``sync_mgr_long_busy`` is high, so it never sends a second long
job.

Start and stop
~~~~~~~~~~~~~~

TRK with explicit parameters names the code phase (chip and fraction) that
held at a reference sample time *S*\ :sub:`ref` and the carrier Doppler
word. The channel uses

* carrier frequency = descriptor IF word + Doppler word (mod 2\ :sup:`32`)
* code rate = descriptor chip rate word + ((Doppler × carrier ratio) >>> 32),
  with the Doppler word signed, the ratio unsigned and an arithmetic shift

and starts at a block *B* that the channel manager chooses, which the
acknowledgment reports. With Δ = (1,024\ *B* - *S*\ :sub:`ref`) mod
2\ :sup:`32`, the code state at the start is

  P = (chip\ :sub:`ref` · 2\ :sup:`32` + frac\ :sub:`ref`) + rate · Δ

  chip = (P >> 32) mod len, frac = P[31:0], mask index = chip mod 33.

TRK is rejected (``BAD_REF_TIME``) when Δ is 2\ :sup:`31` or more, which
means *S*\ :sub:`ref` lies in the future or more than 52 s in the past. TRK on
a running channel re-tasks it at block *B*. Until then the old task runs and
its records keep the old generation. TRK and STOP cancel a pending RECFG.

TRK with from_acq looks up peak ARG2[17:16] of the ACQ result with tag
ARG2[15:0] in the search's result table (see Result table and handoff), as
the table stands when the channel manager takes the command. It then runs
exactly as an explicit TRK with the result's code slot, length, chip,
32-bit fraction and Doppler word, and with *S*\ :sub:`ref` equal to bits 31:0
of the result's reference sample time. The fields ARG0[23:16], ARG1[13:0],
ARG2[31:18], ARG3 and ARG4 are ignored. The descriptor index in ARG0[10:8]
must name the descriptor that the ACQ used, because the handoff phase was
worked out with that descriptor's chip rate. A TRK that names another one is
rejected (``BAD_DESCRIPTOR``), checked right after ``TAG_NOT_FOUND``.

STOP returns the channel to idle before its next slot. No record of the
channel follows the STOP acknowledgment except records already produced.

Latch
~~~~~

LATCH names a channel mask. It captures, for every running channel in the
mask, the state at the first sample of the next block whose processing has
not started when the command is accepted: carrier phase and cycle count,
code chip and fraction, secondary index, the NCO words, the period count of
the running interval and the generation. All latched channels refer to the
same sample. A LATCH that finds a channel's earlier latch still waiting for
its block leaves that latch as it is, so each channel writes one LATCH
record for that block, and the command is still acknowledged OK.

A channel counts as running for a LATCH when its task has started by the
latched sample. A channel whose TRK start block lies after the latch block
is left out, and a re-tasked channel is latched with its old task. When the
latch block is the TRK's start block, the new task has started by the
latched sample, and the record holds the new task's starting state and
generation. A LATCH taken after a TRK of the same channel but before the
start block can name either block, depending on when it is taken, and
latches the old task in the block before the start block and the new task
at the start block. Until the correlator starts block 0 after a core reset,
block 0 is the next block whose processing has not started.

For example, take LATCH commands for every channel pushed back to back, with
four channels running, while block *b* is processed. The commands taken
during block *b* arm a latch at block *b* + 1 for all four. A command taken
during block *b* + 1 finds that latch still waiting on a channel that the
correlator has not yet read in *b* + 1 and leaves it. On a channel already
read it arms block *b* + 2. Every channel therefore writes at most one LATCH
record per block, and a burst spread over *k* blocks gives each running
channel *k* - 1 or *k* records, one at each block from *b* + 1 on.

The state is the one before the latched sample is processed:
the code chip and fraction are the code phase of the latched sample itself
(the convention of TRK's reference sample), the period count is the number
of epochs since the running interval opened,
not counting an epoch at the latched sample, and the generation is the one in
force for the sample before it. Latching does not disturb accumulation.

Loops
~~~~~

The carrier loop is a third-order PLL with a second-order FLL assist and
the code loop a second-order DLL aided by the carrier. Bandwidths are given
in units of 0.125 Hz and the loop update interval T is the dump's
``tcoh_samples`` / 40.92 MHz. The discriminators, gain derivation and filter
arithmetic are given in the Loop arithmetic section. Bn · T above 0.5 is
rejected (``BAD_BANDWIDTH``), which in integers is bw × tcoh_samples >
163,680,000.

Commands
--------

Firmware writes the argument words ``CMD_ARG0`` to ``CMD_ARG5`` and then the
opcode into ``CMD_PUSH``. The push copies the opcode and all six argument
words into a 16-entry queue in one step and assigns the next command ID
(16 bits, 0 after a core reset). The dispatcher holds one more command while
it is being checked and sent, so 17 pushes can be accepted before the first
refusal. A push into a full queue gets ``SLVERR``, is discarded, takes no
command ID and sets ``STATUS.QUEUE_OVERFLOW``. Argument registers keep
their values after a push. A command uses the descriptor as it is when it
leaves the queue, so firmware must not change a descriptor that a queued
command names. The code memory reads ``BOC_MASK`` on every group, so the mask
must only be changed while no TMBOC channel runs.

The dispatcher takes commands from the queue in order, checks them and sends
them to the channel manager or the search. It never waits on a busy search.
Every command produces exactly one acknowledgment record. A rejected command
changes no state. Checks are made in the order listed, and the first that
fails gives the status.

Commands to one channel apply in the order pushed. Commands to the search
and commands to channels have no order between them.

Argument fields common to TRK, RECFG and SYNC (SYNC uses ARG1 for its own
fields and takes no spacings):

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - ARG0
     - 5:0
     - channel
   * - ARG1
     - 20:16
     - early spacing d1, samples
   * - ARG1
     - 28:24
     - very-early spacing d2, samples
   * - ARG5
     - 7:0
     - tcoh, code periods (1 to 255)
   * - ARG5
     - 15:8
     - PLL bandwidth, 0.125 Hz units
   * - ARG5
     - 23:16
     - FLL bandwidth, 0.125 Hz units (0 turns the FLL off)
   * - ARG5
     - 31:24
     - DLL bandwidth, 0.125 Hz units

TRK (0x03)
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - ARG0
     - 10:8
     - descriptor index
   * - ARG0
     - 11
     - from_acq: take code, phase and Doppler from an ACQ result
   * - ARG0
     - 23:16
     - code slot (explicit)
   * - ARG1
     - 13:0
     - code length in chips (explicit)
   * - ARG2
     - 31:0
     - explicit: code phase at S\ :sub:`ref`, chip in 31:18 and fraction in 17:0 (2\ :sup:`-18` chip); from_acq: tag in 15:0, peak in 17:16
   * - ARG3
     - 31:0
     - Doppler word, signed, carrier cycles per sample × 2\ :sup:`32` (explicit)
   * - ARG4
     - 31:0
     - S\ :sub:`ref` bits 31:0 (explicit)

Checks: channel below ``NUM_CHANNELS`` (``BAD_CHANNEL``); descriptor
samples per chip not 0 (``BAD_DESCRIPTOR``); from_acq tag in the result
table (``TAG_NOT_FOUND``); from_acq descriptor index equal to the ACQ's
(``BAD_DESCRIPTOR``); code length 1 to 16,383, slot × 2,048 + length at
most 524,288 and chip below length (``BAD_CODE``); d1 ≤ d2, 3 × d1
below the samples per chip when the descriptor's modulation is BOC(1,1),
and 12 × d1 below the samples per chip when it is TMBOC (``BAD_SPACING``); tcoh at least 1 and tcoh_samples = tcoh × len × samples
per chip at most 4,092,000 (``BAD_TCOH``); each bandwidth × tcoh_samples at
most 163,680,000 (``BAD_BANDWIDTH``); code rate, computed exactly
without wrapping, between 1 and 2\ :sup:`31` - 1 and at most len × 2\ :sup:`22`,
so a code period lasts at least one block, a limit that the loops also keep
(``BAD_RATE``); Δ below 2\ :sup:`31` (``BAD_REF_TIME``).
The channel's code configuration takes the modulation from the descriptor,
with the secondary code not wiped.

RECFG (0x05)
~~~~~~~~~~~~

ARG0 bit 8 selects the secondary-epoch condition. The shadow is the active
settings with d1, d2, tcoh and the three bandwidths replaced. Checks:
channel (``BAD_CHANNEL``), channel not idle (``BAD_STATE``), d1 ≤ d2
and the BOC(1,1) and TMBOC spacing limits of TRK with the channel's
descriptor (``BAD_SPACING``), tcoh (``BAD_TCOH``, with the channel's length and
descriptor), bandwidths against the new tcoh (``BAD_BANDWIDTH``), syncing
with a different tcoh (``SYNC_TCOH``), secondary-epoch condition without a
wiped code (``NOT_WIPED``).

STOP (0x06) and LATCH (0x07)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

STOP takes the channel in ARG0 and is rejected for a channel out of range
(``BAD_CHANNEL``) or idle (``BAD_STATE``). LATCH takes a channel mask, bit
*c* of {ARG1[15:0], ARG0} for channel *c*. Bits of idle channels and
channels at or above ``NUM_CHANNELS`` are ignored, and a latch with no
running channel in its mask is still acknowledged.

ACQ (0x01), ABORT (0x02) and SYNC (0x04)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Word
     - Bits
     - Field
   * - ACQ
     - ARG0
     - 15:0, 18:16, 27:20, 29:28, 31:30
     - tag, descriptor, code slot, spc (0: 1, 1: 2, 2: 4), fold (0: 1, 1: 2, 2: 4)
   * - ACQ
     - ARG1
     - 13:0, 23:16, 31:24
     - code length, nnc, tcoh in code periods
   * - ACQ
     - ARG2, ARG3
     - 31:0
     - first bin Doppler word (signed), bin step word (signed)
   * - ACQ
     - ARG4
     - 7:0, 8, 9, 10
     - bins, sideband mode, reuse snapshot, code-phase window enable
   * - ACQ
     - ARG5
     - 13:0, 29:16
     - window start chip, window length
   * - SYNC
     - ARG1
     - 9:0, 26:16, 30:28
     - secondary slot, secondary length (2 to 1,800), K (1 to 7)
   * - SYNC
     - ARG5
     - as common
     - follow-on tcoh and bandwidths

The dispatcher sends ACQ and ABORT to the search without checking them. The
search checks them and acknowledges them as the Search section describes, so
an accepted ACQ is acknowledged only when its capture ends, and an ACQ that
finds the search queue full is acknowledged ``BUSY``. The dispatcher holds an
ACQ or ABORT only while the search is still checking the previous one, which
takes 15 clocks for an ACQ and 3 for an ABORT and never depends on a
running search. ACQ, ABORT and LATCH acknowledgments carry channel 0 and
generation 0. SYNC goes to the
channel manager like TRK once its channel is below ``NUM_CHANNELS``
(``BAD_CHANNEL``), and the manager makes the other checks listed in
Secondary code synchronization.

For example, when firmware pushes six ACQs and then a TRK of channel 3
while the search is idle, the first ACQ starts at once and the next four fill
the search queue. The sixth is acknowledged ``BUSY``, and the TRK reaches the
channel manager some tens of clocks after its push, without waiting for any
search. The first five ACQs are acknowledged as their captures end, in any
order relative to the TRK's acknowledgment.

An unknown opcode, including 0, is acknowledged with ``BAD_OPCODE``. The
acknowledgment of a command that no channel executed (an unknown opcode,
``BAD_CHANNEL``, ``BAD_DESCRIPTOR``) carries generation 0, and channel
ARG0[5:0] for TRK, RECFG, STOP and SYNC and 0 otherwise. Status 0x20 is
reserved and not produced.

Records and the ring
--------------------

Every record is 64 bytes, written as one burst of eight 64-bit beats.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - record type
   * - 0
     - 15:8
     - channel (0 for records of no channel)
   * - 0
     - 31:16
     - generation
   * - 0
     - 63:32
     - sequence number
   * - 1
     - 47:0
     - sample time
   * - 1
     - 63:48
     - flags: 0 first of generation, 1 truncated, 2 gap, 3 wiped, 4 first of task, 5 loop skipped
   * - 2 to 7
     - 63:0
     - payload

Sequence numbers count every record accepted into the record FIFO, from 0
after a core reset. The host takes records from six sources in round-robin
order, at most one record a clock: command acknowledgments, the channel manager
(swaps), the correlator (latches), the loops (dumps and updates), the search
and the sync unit. Acknowledgments from the dispatcher, the channel manager
and the search share the first source, again in round-robin order. Records
of one source keep their order, and records of different sources have no
order between them. A dropped record takes no sequence number. No record or
acknowledgment is taken from a unit while ``core_rst_n`` is low or in the
first clock after it rises.

.. list-table::
   :header-rows: 1

   * - Type
     - Sample time
     - Payload
   * - ACK (0x01)
     - sample time when acknowledged
     - beat 2: cmd ID 15:0, opcode 23:16, status 31:24, detail 47:32 (the tag for ACQ, else 0); beat 3: start block 37:0 (TRK accepted, else 0)
   * - DUMP (0x02)
     - closing epoch
     - beats 2 to 6: very early, early, prompt, late, very late, each I in 31:0 and Q in 63:32; beat 7: carrier word 31:0, code rate 63:32
   * - UPDATE (0x03)
     - epoch of the dump used
     - beat 2: new carrier word 31:0, new code rate 63:32; beat 3: PLL discriminator 31:0, FLL discriminator 63:32; beat 4: DLL discriminator 31:0; beat 5: effective block 37:0
   * - SWAP (0x04)
     - swap epoch
     - beat 2: shadow version 3:0, secondary-epoch condition 4; flags 0
   * - LATCH (0x05)
     - latched sample
     - beat 2: carrier phase 31:0, cycle count 63:32; beat 3: code fraction 31:0, chip 45:32, secondary index 58:48; beat 4: carrier word 31:0, code rate 63:32; beat 5: period count 7:0; flags 0
   * - OVERFLOW (0x06)
     - when written
     - beat 2: records dropped since the previous overflow record
   * - ACQ (0x07)
     - S0 of the snapshot
     - peaks, noise sum, tag and counts (Search, Record)
   * - SYNC (0x08)
     - epoch of the job's first prompt
     - delay, polarity, task number and peaks (Secondary sync, Results)

UPDATE records are written only when ``CTRL.UPDATE_RECORDS`` is set. The
loops write the DUMP record and the UPDATE record of every dump they
receive, also after the channel has been re-tasked
or stopped. The
ACK of a command carries the channel and the generation after the command.
The SWAP record and the first dump after it carry the new generation, with
the first dump flagged first of generation.

Ring
~~~~

Record *n* (counting from 0 after a core reset) is written to
``RING_BASE`` + 64 × (*n* mod 2\ :sup:`RING_SIZE_LOG2`). The writer keeps up
to four bursts outstanding with ID 0, and ``RING_DONE`` counts the records
whose write responses have arrived, in order. Firmware reads ``RING_DONE``,
reads the records and writes the count it has consumed to ``RING_READ``.
``RING_DONE`` never passes a record whose data has not been acknowledged by
the interconnect, so firmware never sees a slot before its data is in DRAM.

The writer issues record *n* only while *n* - ``RING_READ`` is below the
ring size. While the ring is full it waits, records collect in the 64-entry
FIFO, and when that is also full new records are dropped and counted. When a
FIFO entry is free again after a drop, an OVERFLOW record with the count
takes it ahead of every source, with its own sequence number and the sample
time at which it entered the FIFO. Records already in the FIFO are written
before it.

An error response (SLVERR or DECERR) stops the writer and clears
``RING_CTRL.ENABLE``. Records whose writes were outstanding are counted as
dropped and reported by an OVERFLOW record, ``RING_DONE`` stays at the last record acknowledged in order, and
``STATUS.WRITE_ERROR`` and ``IRQ_STATUS.WRITE_ERROR`` are set. When firmware
sets ``RING_CTRL.ENABLE`` again the writer continues at slot ``RING_DONE``.
``RING_BASE`` and ``RING_SIZE_LOG2`` are only written while
``RING_CTRL.ENABLE`` and ``STATUS.WRITER_RUNNING`` are both clear, and
writes at other times are ignored. ``WRITER_RUNNING`` is set while the
writer is enabled, has a burst outstanding, or drains after an error. An
error response in the same clock as a write that sets ``ENABLE`` wins. EXOKAY
is taken as OKAY.

Register map
------------

Registers are 32 bits at word-aligned byte addresses, and address bits 1:0
are ignored. Every register resets to 0, except the constants ``ID``,
``VERSION`` and ``PARAMS``, and ``RING_SIZE_LOG2``, which resets to 4. An
access to an address not in the table gets ``SLVERR`` and reads as 0. A
write to a read-only register or field gets ``OKAY`` and has no effect, and
``CMD_PUSH`` and ``CODE_DATA_HI`` read as 0. Reserved bits read as 0 and
ignore writes. Write strobes select the bytes written in RW registers and
W1C bits. ``CMD_PUSH`` and ``CODE_DATA_HI`` act on any write whatever its
strobes. A read that meets a write in the same clock is served after it and
returns the written value.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x50505942
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
   * - 0x0008
     - ``PARAMS``
     - RO
     - 7:0 ``NUM_CHANNELS``, 23:8 ``NUM_LANES``
   * - 0x0010
     - ``CTRL``
     - RW
     - 0 ``TWO_BIT``, 1 ``UPDATE_RECORDS``
   * - 0x0014
     - ``STATUS``
     - RO, W1C
     - 0 ``QUEUE_OVERFLOW`` (W1C), 1 ``WRITE_ERROR`` (W1C), 2 ``WRITER_RUNNING``, 3 ``SNAPSHOT_VALID``
   * - 0x0018
     - ``SAMPLE_TIME_LO``
     - RO
     - sample time 31:0 of the next sample; reading it captures the high part
   * - 0x001C
     - ``SAMPLE_TIME_HI``
     - RO
     - 15:0 captured sample time 47:32
   * - 0x0020
     - ``IRQ_STATUS``
     - W1C
     - 0 ``RING_WATERMARK``, 1 ``CMD_REJECTED``, 2 ``QUEUE_OVERFLOW``, 3 ``WRITE_ERROR``, 4 ``RECORD_DROP``, 5 ``ACQ_DONE``, 6 ``SYNC_DONE``
   * - 0x0024
     - ``IRQ_MASK``
     - RW
     - one enable per ``IRQ_STATUS`` bit
   * - 0x0030 to 0x0044
     - ``CMD_ARG0`` to ``CMD_ARG5``
     - RW
     - argument words
   * - 0x0048
     - ``CMD_PUSH``
     - WO
     - 7:0 opcode
   * - 0x004C
     - ``CMD_STATUS``
     - RO
     - 4:0 queue level, 31:16 ID of the last accepted push
   * - 0x0060
     - ``RING_BASE_LO``
     - RW
     - 31:6 ring base 31:6
   * - 0x0064
     - ``RING_BASE_HI``
     - RW
     - 7:0 ring base 39:32
   * - 0x0068
     - ``RING_SIZE_LOG2``
     - RW
     - 4:0, 4 to 20 (other values are stored as the nearest)
   * - 0x006C
     - ``RING_DONE``
     - RO
     - records written and acknowledged
   * - 0x0070
     - ``RING_READ``
     - RW
     - records consumed by firmware
   * - 0x0074
     - ``RING_WATERMARK``
     - RW
     - 0 disables; otherwise ``IRQ_STATUS.RING_WATERMARK`` is set on every acknowledged record that leaves ``RING_DONE`` - ``RING_READ`` at or above it
   * - 0x0078
     - ``DROP_COUNT``
     - RO
     - records dropped since reset
   * - 0x007C
     - ``RING_CTRL``
     - RW
     - 0 ``ENABLE``
   * - 0x0080
     - ``SNAP_THRESHOLD``
     - RW
     - 15:0 snapshot requantization threshold
   * - 0x0088
     - ``BLOCK_CLOCKS``
     - RO
     - 13:0 core clocks from the most recent block's announcement (clock 1 of the block schedule) to the writeback of its last slot's context, 2 + 136 × (``NUM_CHANNELS`` - 1) + 151, updated two clocks after that writeback, 29:16 the largest such count since the core reset
   * - 0x0090
     - ``CODE_ADDR``
     - RW
     - 12:0 word address, 16 secondary table; increments after each ``CODE_DATA_HI`` write
   * - 0x0094
     - ``CODE_DATA_LO``
     - RW
     - chips 31:0 of the word (chip *n* of a word is bit *n*)
   * - 0x0098
     - ``CODE_DATA_HI``
     - WO
     - chips 63:32; the write commits the 64-bit word, and its response waits until the table has taken it
   * - 0x00A0
     - ``BOC_MASK_LO``
     - RW
     - mask bits 31:0 (bit *m* for mask index *m*)
   * - 0x00A4
     - ``BOC_MASK_HI``
     - RW
     - 0 mask bit 32
   * - 0x0100 + 32\ *n*
     - ``DESC_CFG[n]``
     - RW
     - 5:0 input samples per chip, 9:8 modulation (0 BPSK, 1 BOC(1,1), 2 TMBOC, 3 reserved and must not be written), 12 pilot
   * - 0x0104 + 32\ *n*
     - ``DESC_CHIP_RATE[n]``
     - RW
     - nominal code rate word, chips per sample × 2\ :sup:`32`
   * - 0x0108 + 32\ *n*
     - ``DESC_IF[n]``
     - RW
     - IF word, cycles per sample × 2\ :sup:`32`
   * - 0x010C + 32\ *n*
     - ``DESC_RATIO[n]``
     - RW
     - chip rate over carrier frequency, unsigned × 2\ :sup:`32`
   * - 0x0110 + 32\ *n*
     - ``DESC_SUBCARRIER[n]``
     - RW
     - subcarrier word for sideband search

Descriptor *n* is 0 to 7. Words 0x0114 to 0x011C + 32\ *n* are reserved
(read 0, no error). Primary code bit *j* of slot *s* is chip *j* mod 64 of
word *s* × 32 + *j* / 64. Secondary bit *j* of slot *s* is bit *j* mod 64 of
secondary word *s* × 2 + *j* / 64.

``IRQ_STATUS`` bits are set by events and cleared by writing 1. An event in
the same cycle as the clearing write leaves the bit set. ``irq`` follows
its status bits one clock later.

``ACQ_DONE`` is set when the search presents the REC_ACQ record of a
finished ACQ to the host, also for a search stopped by ABORT or a sample gap.
``SYNC_DONE`` is set in the clock after a SYNC record is taken from the sync
unit, whether it enters the record FIFO or is dropped. Both records reach the
ring some clocks after their event, so firmware that handles the interrupt
reads ``RING_DONE`` until the record is there. ``CMD_REJECTED`` is set for
every acknowledgment whose status is neither ``OK`` nor ``OK_REPLACED``,
which includes an ACQ acknowledged ``BUSY``, ``ABORTED`` or
``CAPTURE_ERROR``. ``STATUS.SNAPSHOT_VALID`` is set while the search holds a
valid snapshot (see Capture and the snapshot).

Snapshot writer
---------------

The snapshot writer turns input samples into 2-bit snapshot samples for the
search. A capture starts at the first sample of the first block that begins
after the request, and that sample time is S0. The writer removes the IF
with its own carrier NCO (phase 0 at S0, increased by the IF word per
sample, table and wipe as for tracking), sums D wiped samples, and codes
each sum as a 2-bit sign-magnitude value: the sign is set for a negative
sum and the magnitude when the absolute sum is at least the threshold.
Sixteen snapshot samples fill a 64-bit word, sample *j* in bits 4\ *j* + 3
to 4\ *j* with I sign, I magnitude, Q sign, Q magnitude from bit 4\ *j* + 1,
4\ *j*, 4\ *j* + 3, 4\ *j* + 2. The last word of a capture is filled with
zero codes. A front-end reset or a sample gap during a capture ends it with
an abort.

Search
------

The search finds a signal in a snapshot of 2-bit samples by testing every
code phase at every Doppler bin. It captures the snapshot once, then replays
it at one sample per core clock, one pass per Doppler bin and group of code
phases. Each of the ``NUM_LANES`` lanes correlates the replayed samples with
the replica at its own code phase. A short post-pass phase then resolves the
fold ambiguity and refines the Doppler of each peak found. This section
defines every value the search reports, exactly enough for a bit-exact
model.

Commands
~~~~~~~~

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
Code 3 of spc or fold names no value, so *s* and *L* are undefined for it and
it is refused before any check that uses them. For example, spc code 3 on a
descriptor with 40 input samples a chip gives ``BAD_SEARCH``.

.. list-table::
   :header-rows: 1

   * - Check
     - Status
   * - spc and fold codes are not 3
     - ``BAD_SEARCH``
   * - *n*\ :sub:`inp` is not 0 and is a multiple of *s*
     - ``BAD_DESCRIPTOR``
   * - len is 1 to 16,383 and slot × 2,048 + len is at most 524,288
     - ``BAD_CODE``
   * - *L* divides len, bins and nnc are not 0, sideband mode has *s* = 4, an enabled window has a start below len and a length of 1 to len / *L*
     - ``BAD_SEARCH``
   * - tcoh is not 0 and *T* is at least ``NL`` + 64
     - ``BAD_TCOH``
   * - *N* is at most 262,144
     - ``BAD_SEARCH``
   * - every bin *b* has a Doppler word first + *b* × step, computed exactly without wrapping, of -2\ :sup:`31` to 2\ :sup:`31` - 1, and a replica rate *R*\ :sub:`b` (Replica) of 0 to 2\ :sup:`33` - 1
     - ``BAD_RATE``
   * - the queue has a free entry
     - ``BUSY``

The rate check keeps every replica stream moving forward by less than two
chips a snapshot sample, which is what the replica and the peak scanner can
follow. Real signals stay within a few millionths of a chip of 1 / *s* chip
a sample, so only a descriptor or a Doppler range that is wrong for the
signal is refused. Because the Doppler words of the bins rise or fall
steadily and *R* never falls as the Doppler word rises, the first and the
last bin decide the check. For example, 4 input samples a chip at *s* = 1
(*D* = 4) with ratio 0xFFFF_FFFF and a first Doppler word of 0x4800_0000
gives *R* = 2\ :sup:`32` + 4 × 0x47FF_FFFF, about 2.12 chips a sample, and
the ACQ is refused ``BAD_RATE``. With a first Doppler word of 0x3C00_0000
the rate is about 1.94 chips a sample and the ACQ is accepted.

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
~~~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~

Doppler words are signed carrier cycles per input sample × 2\ :sup:`32`. Bin
*b* (0 to bins - 1) has the Doppler word dop\ :sub:`b` = first + *b* × step,
which the rate check keeps within the signed 32-bit range, and the carrier
word per snapshot sample

  *F*\ :sub:`b` = *D* × dop\ :sub:`b` (mod 2\ :sup:`32`)

Every pass runs a 32-bit phase per lane segment that starts at 0 with
snapshot sample 0 and adds the segment's carrier word once per sample. With
*i* = phase[31:27] and the cos/sin table of the Per-sample arithmetic section,
sample *k* of levels *I*, *Q* is wiped to

  wI = *I* · cos[*i*] + *Q* · sin[*i*], wQ = *Q* · cos[*i*] - *I* · sin[*i*]

so \|wI\| and \|wQ\| are at most 66.

Replica
~~~~~~~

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
so lane *l* tests the code phase Φ\ :sub:`l` at the centre of sample 0.

Main passes
~~~~~~~~~~~

The main passes run bin by bin, and within a bin group *g* = 0 to
*G*\ :sub:`b` - 1. The first group of every bin starts its stream at chip
(*p*\ :sub:`0` mod *P*\ :sub:`f`) / *s* with fraction 2\ :sup:`31` / *s* and
rate *R*\ :sub:`b` (the rate of dop\ :sub:`b`). Group *g* + 1 continues the
stream of group *g*, so its lane *l* has replica index
*g* × *W*\ :sub:`p` + *l* and the lane index
*u* = (*p*\ :sub:`0` mod *P*\ :sub:`f`) + *g* × *W*\ :sub:`p` + *l*.

Reducing the start changes no cell, because a start moved by len / *L*
chips only exchanges the fold sub-streams. The unfolding pass counts its
chains from the lane phase Φ and its resolved phases from *u*, which names
the same phase as Φ. For example, at len 1,024, *s* = 1 and *L* = 4 (*P*\ :sub:`f` = 256), a
window from chip 300 starts the stream at chip 44, and a signal at chip 305
peaks in lane 5 with folded phase 49 and Φ at chip 49.5. The unfolding pass
then finds it in chain 1 and resolves phase 305.

The start fraction is half a lane. A snapshot sample spans 1 / *s* chip, and
the replica takes the chip at Φ\ :sub:`j`, so with the stream on a chip edge
a code Doppler of either sign would move Φ\ :sub:`j` just above or just below
the edge and the chip picked for a whole sample would change with it. Half a
lane in, Φ\ :sub:`j` stays in the middle of its sample, and Φ of the best lane
is within half a lane (1 / (2\ *s*) chip) of the signal phase at the centre
of snapshot sample 0, apart from noise. For example, at *s* = 2 and
*p*\ :sub:`0` = 0, lane 3 starts at chip 1 with fraction 0xC000_0000.

Lane *l* of group *g* holds the folded phase *u* mod *P*\ :sub:`f` and is a
cell when *g* × *W*\ :sub:`p` + *l* < *N*\ :sub:`p`. The lane index *u* is
the folded phase itself unless a window runs on past *P*\ :sub:`f`, where it
is the folded phase plus *P*\ :sub:`f`.

In sideband mode the lanes split into halves. Lanes *l* and *l* + ``NL`` / 2
test the same phase with the same replica (σ = +1), the lower half wiped at
*F*\ :sub:`b` + *F*\ :sub:`sc` and the upper half at *F*\ :sub:`b` -
*F*\ :sub:`sc`, where *F*\ :sub:`sc` = *D* × subcarrier word.

Lane sums and power
~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~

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
in this order. Each peak keeps its bin, folded phase, value, lane index *u*
and the phase Φ of its lane.

Post-passes
~~~~~~~~~~~

Every valid peak gets a resolved phase and a refined Doppler. The post-passes
use the descriptor's replica (σ of a pass that is not a sideband pass, also
after a sideband search) and never sideband wipe.

Unfolding, fold *L* > 1. One pass per valid peak, in peak order, at its bin
(carrier *F*\ :sub:`b`, rate *R*\ :sub:`b`). The lanes form *L* chains of
*E* = ``NL`` / *L* lanes. Chain *m* has an unfolded stream (sub-stream 0
only) whose start phase is Φ + *m* × len / *L* chips - (*E* / 2) × *R*
(mod len), and lane *e* of the chain holds the resolved phase
(*u* + *m* × *P*\ :sub:`f` - *E* / 2 + *e*) mod (len × *s*). The
lane of largest *S* over the pass (the lowest lane among equal values) gives
the resolved phase and its lane phase Φ\ :sub:`r`. With *L* = 1 the resolved
phase is the folded phase and Φ\ :sub:`r` = Φ.

Refinement. One pass for all valid peaks. The lanes form 16 groups of
*E* = ``NL`` / 16. Group 4\ *i* + *q* serves peak *i* at the offset
*o*\ :sub:`q` = -3, -1, 1, 3 for *q* = 0 to 3. Its stream starts at
Φ\ :sub:`r` - (*E* / 2) × *R*\ :sub:`b` (mod len) with rate *R*\ :sub:`b` of
the peak's bin, and its carrier word is
*F*\ :sub:`b` + *D* × ((*o*\ :sub:`q` × step) >>> 3). For each peak the
group that holds the largest single-lane *S* wins (the lower *q* among equal
values), and its *o* is the refinement offset. The refined Doppler word is
dop\ :sub:`b` + ((*o* × step) >>> 3) (mod 2\ :sup:`32`), which leaves at
most an eighth of a step of error.

Code refinement. The same pass also refines the code phase of each valid
peak, because a lane is 1 / *s* chip wide and rounding to the nearest lane
would leave up to half a chip at *s* = 1. It uses three cells of the winning
group 4\ *i* + *q* of peak *i*: its lanes *E* / 2 - 1, *E* / 2 and *E* / 2 + 1,
whose *S* over the pass are *l*, *c* and *r*. Lane *E* / 2 is the lane phase
Φ\ :sub:`r` itself, and its neighbours lie one lane (*R*\ :sub:`b`) before and
after it. With *m* = min(*l*, *r*), the differences

  *x* = max(*l*, *r*) - *m*, *y* = *c* - *m*

are compared with constant multiples, and the count *n* (0 to 3) of the three
constants *K* of the table below for which 256 × *x* > *K* × *y* holds gives
the magnitude of the refinement ρ in eighths of a lane. ρ = *n* when *r* > *l*,
ρ = -*n* when *l* > *r*, and ρ = 0 when *l* = *r*. All products are exact.
*y* is negative when *c* lies below both neighbours, and then every
comparison with *x* > 0 holds.

.. list-table::
   :header-rows: 1

   * - *s*
     - *K*
   * - 1
     - 1, 14, 53
   * - 2
     - 22, 73, 135

ρ is 0 when *s* = 4, when the descriptor is not BPSK (BOC(1,1) and TMBOC have
a narrower correlation peak that the constants do not fit) and for an invalid
peak. The constants are the ratio *x* / *y* at an error of 1/16, 3/16 and
5/16 of a lane for the correlation triangle 1 - \|τ\| in chips, squared,
times 256 and rounded. With *m* taken away, a noise floor common to the three
cells cancels. ρ stops at ±3, so a signal half a lane off still leaves an
eighth of a lane of error. The refined lane phase is

  Φ\ :sub:`c` = Φ\ :sub:`r` + ((ρ × *R*\ :sub:`b`) >>> 3) (mod len)

with ρ × *R*\ :sub:`b` a signed product on the 32-bit-fraction phase scale
and >>> an arithmetic shift.

For example, take a GPS L1 C/A search with ``NL`` = 64: an ACQ at *s* = 1
and fold 1 of a 1,023-chip code, whose descriptor gives 40 input samples a
chip (40.92 MHz), chip rate word 0x0666_6666 and carrier ratio 0x002A_8E4C
(1 / 1,540), so *D* = 40 and *E* = 4. Its first Doppler word is 0xFFFC_CC00
and its step 0x0000_CD00 (about -2,000 Hz and 500 Hz), over 9 bins. Bin 6 has
dop\ :sub:`b` = 0x0001_9A00 (about 1,000 Hz), a code Doppler of
(dop\ :sub:`b` × ratio) >>> 32 = 68 and *R*\ :sub:`b` = 2\ :sup:`32` +
40 × 68 = 0x1_0000_0AA0. A peak of that bin at folded phase 500 has the lane
phase Φ\ :sub:`r` = Φ = 0x8000_0000 + 500 × *R*\ :sub:`b`, which is chip 500,
fraction 0x8014_C080. Say it wins at *q* = 2 (*o* = 1), so the cells are
lanes 9, 10 and 11 of the refinement pass, with *l* = 50, *c* = 9,050 and
*r* = 1,050. Then *m* = 50, *x* = 1,000 and *y* = 9,000. 256 × *x* = 256,000
is above 1 × 9,000 and 14 × 9,000 = 126,000 but not above 53 × 9,000 =
477,000, so *n* = 2 and, since *r* > *l*, ρ = +2. (2 × *R*\ :sub:`b`) >>> 3
= 0x4000_02A8, and Φ\ :sub:`c` is chip 500, fraction 0xC014_C328.

The post-passes run on the lane array of the main passes. Each chain of
lanes is a run of whole lane segments whose top lane takes its own replica
stream, and every segment has its own carrier word, so a refinement pass
serves four peaks at four offsets each. With fewer than four valid peaks the
groups of a missing peak repeat the stream and carrier of peak 0, and their
sums are ignored. The winners are taken from the noncoherent sums as the power
unit writes the last interval of the pass, in lane order. A post-pass adds
nothing to the noise sum or the cell count and never enters the peak list.

For example, with ``NL`` = 512 and *L* = 4, an unfolding pass forms four
chains of 128 lanes, and a winner in lane 300 is lane *e* = 44 of chain
*m* = 2, so its resolved phase is *u* + 2 × *P*\ :sub:`f` - 20
(mod len × *s*).

Passes and cycles
~~~~~~~~~~~~~~~~~

There are bins × *G*\ :sub:`b` main passes, and with *V* valid peaks there
are *V* unfolding passes when *L* > 1 and one refinement pass when *V* > 0.
Every pass replays its *N* samples in *N* consecutive clocks, and a pass
never starts before the replica for it is completely preloaded. The replica
of a main pass is preloaded while the pass before it replays. For the first
group of a bin the preload takes the bin setup, the first code words and one
value a clock, and is done about ``NL`` + 36 clocks after that pass starts.
For a later group it is done about ``NL`` clocks after. Because *T* is at
least ``NL`` + 64, the preload is done before the pass before it ends in
every ACQ the checks admit, so the main passes run back to back. A preload
that is late all the same holds the next pass until it is done. The
post-passes need the sorted peak list, and the refinement pass needs every
unfolding result, so the post-passes run one at a time, each from its own
replica preload to the drain of its sums. With the capture excluded the
search takes

  cycles = *N* × (bins × *G*\ :sub:`b` + post-passes) + *t*

where the tail *t* holds the drain of the last main pass through the power
unit and the peak scanner (about 2 × ``NL`` clocks), the multiplier products
that set up the post-passes and the code refinement (a few tens of clocks
per peak), and for every
post-pass its replica preload of ``NL`` / *L* or ``NL`` / 16 values and its
drain through the power unit (about ``NL`` clocks). Clocks that a main pass
waits for a late preload would also count in *t*. The cycle count in the
record counts core clocks from the start of the first pass to the record.

The requirements' pass formula counts the main passes only, *N* × bins ×
*G*\ :sub:`b`, and the post-passes must fit inside its 3%. For the measured
search (``NL`` = 512, 1,023-chip code, *s* = 2, *L* = 1, 21 bins, four held
peaks, so 84 main passes and one refinement pass) ``make search-targets``
gives:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - lane utilization
     - 99.90%
     - at least 95%
   * - cycles (record resolution 64) against *N* × 84 = 171,864
     - 175,872, +2.33%
     - within 3%

Record
~~~~~~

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
     - 47:45
     - peak *i* code refinement ρ, signed eighths of a lane (0 when not valid)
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

Lane clock and reset
~~~~~~~~~~~~~~~~~~~~

The lane array runs on a gated copy of the core clock. The gate opens when
an ACQ leaves the queue and closes when the search is idle again, after the
ACQ's record or, for an ACQ that ends without one, its acknowledgment. While the search is idle the
gated clock has no edges, and a search gives it at least *N* edges for every
pass.

A core reset returns the search to idle. In the first clock after
``core_rst_n`` rises the queue is empty, the command port is ready, no
acknowledgment or record is pending, the snapshot is invalid and no replica
preload, pass or post-pass is left over. A command or handoff lookup in that
clock is served normally.

Result table and handoff
~~~~~~~~~~~~~~~~~~~~~~~~

A REC_ACQ without the truncated flag enters a table of the last four
results, replacing the oldest. A lookup names a tag and a peak and takes the
newest entry with that tag. It returns not found when no entry has the tag
or when the named peak of the newest entry is invalid, also when an older
entry with the same tag holds a valid peak there. A core reset, a front-end
reset and a sample gap empty the table. ABORT leaves the table as it stands,
and a search that it stops after the acknowledgment enters nothing, because
its record is truncated. For peak *i* of an entry the channel manager reads:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - reference sample time
     - S0
   * - code slot, len, descriptor
     - as in the ACQ
   * - code phase at S0, chip and 32-bit fraction
     - Φ\ :sub:`c` - ((*R*\ :sub:`in` × (*D* - 1)) >> 1) (mod len), with *R*\ :sub:`in` = chip rate word + ((dop × ratio) >>> 32) at the refined dop
   * - Doppler word
     - the refined Doppler word

The correction moves the phase from the centre of the first snapshot
sample, which sums input samples S0 to S0 + *D* - 1, to S0. Without the
code refinement the handoff phase would be within 1 / (2\ *s*) chip of the
signal. With it, a BPSK signal at *s* = 1 or 2 is handed off within a quarter
chip at any sub-sample code offset, apart from noise and the residual Doppler
error. At *s* = 4 the lane alone leaves at most an eighth of a chip. For the
example above, the refined Doppler word is 0x0001_9A00 + (0x0000_CD00 >>> 3)
= 0x0001_B3A0, its code Doppler is 72, so *R*\ :sub:`in` = 0x0666_66AE and
(*R*\ :sub:`in` × 39) >> 1 = 0x7CCC_D241. The handoff phase is then chip 500,
fraction 0x4347_F0E7.

Secondary sync
--------------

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
the channel's task number *t*, the generation *g* that the restart swap
gave the channel, the secondary slot, the length Ns (2 to 1,800) and K (1 to
7). A job with ``cancel`` set ends the channel's job.

A job counts the prompts of channel *c* and task *t*. Its first prompt is the
first of them whose ``generation`` is *g*, and prompts of the task with any
other generation before it are ignored. Once the first prompt is counted,
later prompts of the task count whatever their generation, so a swap during
accumulation (a RECFG of the bandwidths, for example) does not disturb the
job. For example, a job with *g* = 0x0101 that sees prompts of its task with
generations 0x0100, 0x0101, 0x0102 and 0x0100 ignores the first and counts
the other three as epoch counts 0, 1 and 2.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - start, channel has no job
     - the job starts with the channel's next prompt of task *t* and generation *g*
   * - start, channel has a job
     - the old job ends without a result and the new one starts
   * - cancel, channel has a job
     - the job and its pool regions are freed in the clock after the cancel, and no result follows
   * - cancel, channel has no job
     - no effect
   * - start with Ns above 128 while ``sync_mgr_long_busy`` is high for another channel
     - the manager must not send it, and the unit drops it and the checker reports it

A job is accepted in the clock where ``mgr_sync_job_valid`` and
``sync_mgr_job_ready`` are both high. The job takes prompts that reach the
port in the same clock or later, so a prompt of task *t* and generation *g*
that arrives together with the job is the job's first.
``sync_mgr_job_ready`` is low during reset and in the first clock after it,
and high otherwise.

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
ignored, as are prompts before the first as described under Jobs. A job
whose channel changes task waits until it is cancelled.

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

as an exact s30 value (\|R\| ≤ 1,800 × 7 × 32,768 < 2\ :sup:`29`). Bit *i* of the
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
R(19) = -140 and every other \|R\| below 140, the result is delay 0, polarity 0,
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
     - delay of the largest \|R\|, 0 to Ns - 1
   * - ``polarity``
     - 1 when R at that delay is negative
   * - ``peak``
     - largest \|R\|, u30 in 32 bits
   * - ``second_peak``
     - second-largest \|R\| over all other delays, u30 in 32 bits

The SYNC record (type 0x08) carries the channel, generation 0 and flags 0,
because the generation can change while a job runs and the manager matches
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

Resets
------

Both resets are asserted asynchronously and released synchronously.

Front-end reset alone. The front-end side of the sample FIFO is cleared and
samples are ignored while ``fe_rst_n`` is low. The core discards its partial
block and reuses that block's number and sample times for the next complete
block, which is a gap block. A running capture is aborted. Registers,
queues, channels and the ring are not affected.

Core reset alone. Every channel returns to idle, every queue and the record
FIFO are emptied, registers take their reset values, the code tables keep
their contents, the sample time restarts at 0 at the first block after the
reset and command IDs and sequence numbers restart at 0. The front end sees a full FIFO and drops
samples while the core is in reset. No AXI channel is ready and no AXI
master request is valid while ``core_rst_n`` is low, and no burst or
response is left half done because ``core_rst_n`` is ARESETn of both ports.
An access may start in the first cycle after ``core_rst_n`` rises. It is
served normally, and the ready signals answer it at the earliest one clock
later.

Loop arithmetic
---------------

The loops unit turns every dump into new carrier and code NCO words. It
measures three discriminators on the dump's sums, derives the loop gains from
the dump's bandwidths and T, and advances a per-channel filter state. This
section defines that arithmetic bit-exactly. Everything is integer, and every
rounding is stated.

Notation. ``a >>> k`` is an arithmetic shift right (floor of a / 2\ :sup:`k`),
``a << k`` a shift left, ``bitlen(v)`` the number of bits of the unsigned value
*v* (0 for 0), and ``clamp(v, lo, hi)`` saturation. Widths are given as
s\ *n* (two's complement) or u\ *n*. Unless a width is stated, values are exact
integers.

Inputs
~~~~~~

A dump supplies the fields below. The very early and very late sums are
recorded but not used by the loops.

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``sums[TAP_E]``, ``sums[TAP_P]``, ``sums[TAP_L]``
     - early, prompt and late sums E, P, L, each s32 I and Q
   * - ``carrier_freq``, ``code_rate``
     - NCO words in force for the interval, used to reseed the state and (``code_rate``) for the spacing factor
   * - ``loop.pll_bw``, ``loop.fll_bw``, ``loop.dll_bw``
     - bandwidths *bw* in units of 0.125 Hz (u8)
   * - ``loop.tcoh_samples``
     - interval length *N* in samples (u23), so T = *N* / 40.92 MHz
   * - ``next_tcoh_samples``
     - length *N*\ :sub:`next` in samples (u23) of the interval that opens at the dump's closing epoch, which the update governs
   * - ``early_spacing``
     - early tap spacing *d*\ :sub:`1` in input samples (u5) in force for the interval
   * - ``carrier_ratio``
     - chips per carrier cycle × 2\ :sup:`32` (u32)
   * - ``code_len``
     - code length len in chips (u14), for the limit on the code rate word
   * - ``modulation``
     - replica modulation in force for the interval (u2: 0 BPSK, 1 BOC(1,1), 2 TMBOC), for the spacing factor
   * - ``flags``
     - ``FIRST_OF_TASK``, ``FIRST_OF_GEN``, ``TRUNCATED``, ``WIPED``
   * - ``channel``, ``task_id``, ``generation``, ``epoch_time``
     - addressing and the record headers

Channel state
~~~~~~~~~~~~~

Each channel keeps the state below. Frequency values carry 32 fraction bits
below the NCO word's LSB, so the word is bits 63:32 of the state.

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - *F*
     - s64
     - carrier frequency integrator, cycles per sample × 2\ :sup:`64`
   * - *R*
     - s64
     - carrier frequency rate, change of *F* per update, same unit
   * - *C*
     - s64
     - code rate integrator, chips per sample × 2\ :sup:`64`, including carrier aiding
   * - *W*\ :sub:`prev`
     - u32
     - the carrier word last written (or seeded)
   * - *E*\ :sub:`prev`
     - u24
     - bits 23:0 of the ``epoch_time`` of the last update, where the interval now closing opened
   * - *H*\ :sub:`I`, *H*\ :sub:`Q`
     - s16 each
     - normalized prompt of the last update, for the FLL
   * - *H*\ :sub:`valid`
     - 1
     - *H* holds a prompt of the running task
   * - *task*
     - u8
     - task of the state
   * - *valid*
     - 1
     - state written since core reset

Additions into *F* and *R* wrap modulo 2\ :sup:`64`. Additions into *C*
saturate, as given under Filter update, so *C* holds every code rate that
TRK admits.

Order of operations
~~~~~~~~~~~~~~~~~~~

Dumps are processed in arrival order. For each dump:

1. A DUMP record is written.
2. If ``TRUNCATED`` is set the DUMP record carries ``LOOP_SKIPPED`` (flag
   bit 5), and the update below runs with *e*\ :sub:`p` = *e*\ :sub:`f` =
   *e*\ :sub:`d` = 0 (see Interval changes).
3. The state is reseeded when ``FIRST_OF_TASK`` is set, *valid* is 0, or
   *task* differs from the dump's ``task_id``:
   *F* = sext(``carrier_freq``) << 32, *R* = 0, *C* = ``code_rate`` << 32,
   *W*\ :sub:`prev` = ``carrier_freq`` and *H*\ :sub:`valid` = 0. The update
   then proceeds on the reseeded state.
4. The discriminators, gains and filter below are computed, the state is
   written back with *task* = ``task_id``, *valid* = 1,
   *H*\ :sub:`valid` = 1 and *E*\ :sub:`prev` = ``epoch_time`` mod
   2\ :sup:`24`, and the NCO update and (with
   ``CTRL.UPDATE_RECORDS``) an UPDATE record are produced.

Vector normalization
~~~~~~~~~~~~~~~~~~~~

Sums are scaled to 16 bits before the CORDIC. For a set of signed values
*v*\ :sub:`k` let *n* = bitlen(max\ :sub:`k` \|\ *v*\ :sub:`k`\ \|) and
*s* = *n* - 15. Every value is scaled by the same shift::

  v' = v >>> s      (s > 0)
  v' = v << -s      (s <= 0)

which gives s16 values with the largest magnitude in [2\ :sup:`14`, 2\ :sup:`15`]
(all zero when every input is 0). Three sets are normalized: the prompt
(P\ :sub:`I`, P\ :sub:`Q`) giving P', the four values of E and L together
giving E' and L', and the FLL pair (*cross*, *dot*).

CORDIC
~~~~~~

One CORDIC serves all discriminators. It has 16 iterations, *i* = 0 to 15.
*x* and *y* are s20, *z* is u20 modulo 2\ :sup:`20`. The CORDIC gain
(about 1.6468) is not removed, because angles do not depend on it and the two
envelopes only enter a ratio.

Vectoring. The inputs are a normalized pair (a', b'), and
*x* = 4a', *y* = 4b', *z* = 0. If *x* < 0 the vector is rotated by half a
cycle: *x* = -*x*, *y* = -*y*, and *z* = 2\ :sup:`19` in four-quadrant mode
or *z* = 0 in two-quadrant mode. Then for every *i*, with *x* and *y* the
values before the step::

  y >= 0:  x += y >>> i,  y -= x >>> i,  z += A[i]
  y <  0:  x -= y >>> i,  y += x >>> i,  z -= A[i]

The angle is ((*z* + 8) mod 2\ :sup:`20`) >>> 4 read as s16, in units of
2\ :sup:`-16` cycle. The magnitude is the final *x* (u19). The angle table
is round(atan(2\ :sup:`-i`) / 2π × 2\ :sup:`20`):

.. list-table::
   :header-rows: 1

   * - *i*
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - A[*i*]
     - 131072
     - 77376
     - 40884
     - 20753
     - 10417
     - 5213
     - 2607
     - 1304
   * - *i*
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - A[*i*]
     - 652
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5

Linear (division). The inputs are the envelopes *m*\ :sub:`E` and
*m*\ :sub:`L`. With *X* = *m*\ :sub:`E` + *m*\ :sub:`L` and
*Y* = *m*\ :sub:`E` - *m*\ :sub:`L`, the start is *x* = *X* >> 1,
*y* = *Y* >>> 1, *z* = 0, and for every *i*::

  y >= 0:  y -= x >> i,  z += 2^(18-i)
  y <  0:  y += x >> i,  z -= 2^(18-i)

The quotient is clamp((*z* + 4) >>> 3, -32768, 32767), about
2\ :sup:`15` · *Y* / *X*. When *X* = 0 the quotient is 0.

Ratio. The inputs are two gain mantissas *Y* and *X* (u16, both in
[2\ :sup:`15`, 2\ :sup:`16`)). The start is *x* = *X*, *y* = *Y*, *z* = 0, the
iterations are those of the linear mode, and the ratio is
rat(*Y*, *X*) = (*z* + 4) >> 3 (u16), about 2\ :sup:`15` · *Y* / *X*. Here *z*
stays between 0 and 2\ :sup:`19`, so no clamp is needed.

Discriminators
~~~~~~~~~~~~~~

All three are s16. The UPDATE record carries them sign-extended to 32 bits.

.. list-table::
   :header-rows: 1

   * - Discriminator
     - Definition
     - Unit
   * - PLL, *e*\ :sub:`p`
     - angle of vectoring on P', four-quadrant when ``WIPED`` is set, else two-quadrant (Costas, within ±1/4 cycle)
     - 2\ :sup:`-16` cycle
   * - FLL, *e*\ :sub:`f`
     - angle of vectoring on the normalized (*cross*, *dot*) as (b, a), four-quadrant when ``WIPED`` is set, else two-quadrant
     - 2\ :sup:`-16` cycle per interval
   * - DLL, *e*\ :sub:`d`
     - quotient of the linear CORDIC on the magnitudes of E' and L'
     - 2\ :sup:`-16` chip

The FLL uses the current prompt P' and the stored one *H*::

  dot   = P'_I · H_I + P'_Q · H_Q
  cross = P'_Q · H_I - P'_I · H_Q

*e*\ :sub:`f` is 0 when *H*\ :sub:`valid` is 0 (after a reseed) or the dump
carries ``FIRST_OF_GEN``, because the previous prompt then belongs to an
interval of another length or is not adjacent.

The DLL quotient is (\|E\| - \|L\|) / (\|E\| + \|L\|) in Q15, which read in
units of 2\ :sup:`-16` chip is half the normalized envelope difference. This
equals the code error for early and late taps one chip apart. With taps
closer together the discriminator slope is lower by the factor
1 / (2 - 2Δ), where Δ = *d*\ :sub:`1` × ``code_rate`` / 2\ :sup:`32` is the
early spacing in chips. The DLL gains carry the inverse factor (see Gains),
so the code loop of a BPSK signal runs at its commanded bandwidth at
every spacing. A BOC(1,1) replica has the main lobe 1 - 3\|τ\| and the
steeper slope 3 / (2 - 6Δ), and the gains of a BOC channel carry that
inverse instead. The lobe reaches zero at Δ = 1/3 chip, where the
discriminator has no linear range left, which is why TRK and RECFG reject
3 × *d*\ :sub:`1` at or above the samples per chip for a BOC(1,1)
descriptor. TMBOC has a slope of its own, given with the spacing factor.

Gains
~~~~~

Gains are pseudo-floating values (*m*, *e*) with value *m* · 2\ :sup:`e`, a
u16 mantissa and an s10 exponent. The conversion and the product are:

* norm(*v*) for unsigned *v*: (0, 0) for *v* = 0, else with
  *n* = bitlen(*v*), *m* = *v* >> (*n* - 16) when *n* ≥ 16 or
  *v* << (16 - *n*) otherwise, and *e* = *n* - 16.
* (*m*\ :sub:`a`, *e*\ :sub:`a`) ⊗ (*m*\ :sub:`b`, *e*\ :sub:`b`): with
  *p* = *m*\ :sub:`a` · *m*\ :sub:`b`, the result is
  (*p* >> 16, *e*\ :sub:`a` + *e*\ :sub:`b` + 16) when *p* ≥ 2\ :sup:`31`,
  else ((*p* >> 15) mod 2\ :sup:`16`, *e*\ :sub:`a` + *e*\ :sub:`b` + 15).

With U = (53740, -44), which is 1 / (8 × 40.92 MHz) in the units of *bw*,
each loop computes Bn/f\ :sub:`s` and Bn·T as::

  u  = norm(bw) ⊗ U
  x  = u ⊗ norm(N)
  ux = u ⊗ x

The index *j* = min(256, ((*m*\ :sub:`x` >> -(*e*\ :sub:`x` + 10)) + 1) >> 1),
which is Bn·T × 512 rounded, and *j* = 256 when *e*\ :sub:`x` + 10 ≥ 0. It
selects the coefficients P1[*j*] to S2[*j*] of the correction table below.
The gains are then:

.. list-table::
   :header-rows: 1

   * - Loop
     - Gains
   * - PLL (third order, *bw* = ``pll_bw``)
     - *g*\ :sub:`1` = (P1[*j*] ⊗ u) ⊗ b, *g*\ :sub:`2` = P2[*j*] ⊗ ux, *g*\ :sub:`3` = P3[*j*] ⊗ (ux ⊗ x)
   * - FLL (second order, *bw* = ``fll_bw``)
     - *h*\ :sub:`1` = S1[*j*] ⊗ u, *h*\ :sub:`2` = S2[*j*] ⊗ ux
   * - DLL (second order, *bw* = ``dll_bw``)
     - *k*\ :sub:`1` = ((S1[*j*] ⊗ u) ⊗ σ) ⊗ b, *k*\ :sub:`2` = (S2[*j*] ⊗ ux) ⊗ σ

Each loop uses its own *u*, *x* and *j*. A bandwidth of 0 gives zero gains,
so ``fll_bw`` = 0 turns the FLL off. The interval ratio b and the spacing
factor σ are defined below.

A gain multiplies a discriminator *d* (s16) in state units as::

  T(d, (m, e)) = (d · m) << k       (k = e + 48 >= 0, modulo 2^64)
  T(d, (m, e)) = (d · m) >>> -k     (k < 0)

Spacing factor. The DLL gains are multiplied by σ, which cancels the slope
of the discriminator. It is about 2 - 2Δ for BPSK, 2/3 - 2Δ for BOC(1,1)
and 66/179 - 2Δ for TMBOC, taken from the dump's ``modulation``. With
*p* = *d*\ :sub:`1` · (``code_rate`` >> 16), where *d*\ :sub:`1` is
``early_spacing``::

  σ = (clamp(65536 - p, 4096, 65535), -15)        BPSK
  σ = (clamp(43691 - 2p, 256, 65535), -16)        BOC(1,1)
  σ = (clamp(24164 - 2p, 256, 65535), -16)        TMBOC

For BPSK, taps one chip apart (Δ = 0.5) give σ ≈ 1, and the clamp holds σ
at 1/8 for a spacing of 15/16 chip or more, where the discriminator has no
linear range left. The BOC(1,1) factor is not held at 1/8, because TRK and
RECFG admit BOC(1,1) spacings up to just below Δ = 1/3 chip, where σ must fall
as low as 2 / (3 × samples per chip). The lowest admitted case is
*d*\ :sub:`1` = 20 at 61 samples a chip, with σ ≈ 0.011 (a mantissa of
731), so the clamp at 1/256 is only reached beyond the admitted spacings. For
example, on a 1.023 Mcps code at 40.92 Msps (``code_rate`` = 107,374,182,
*p* = 6,552) with *d*\ :sub:`1` = 4 samples, Δ = 0.1 chip and σ = (58984, -15) ≈ 1.8 for BPSK and (30587, -16) ≈ 0.467
for BOC(1,1).

TMBOC. The replica of an L1C pilot follows the mask, so the correlation of
a TMBOC channel is 29/33 of the BOC(1,1) correlation plus 4/33 of the
BOC(6,1) one. The BOC(6,1) correlation has twelve lobes a chip, with the
value (-1)\ :sup:`k` (12 - *k*) / 12 at τ = *k* / 12 chip and straight
lines between, so its main lobe is 1 - 23\|τ\| out to 1/12 chip. Inside
that the combined correlation is 1 - (179/33)\|τ\|, the discriminator slope
is 179 / (66 - 358Δ), and σ = 66/179 - 2Δ cancels it exactly. The
constant 24,164 is 66/179 × 2\ :sup:`16` rounded. For example at
40 samples a chip (``code_rate`` = 107,374,182, so ``code_rate`` >> 16 =
1,638) with *d*\ :sub:`1` = 2, Δ = 0.05 chip and σ = (17612, -16) ≈ 0.2687.

The factor sets the bandwidth while the code error stays below Δ and below
1/12 - Δ chip, where the early or late tap reaches the edge of the BOC(6,1)
main lobe (0.033 chip at *d*\ :sub:`1` = 2 and 40 samples a chip). Past
that edge one tap sees almost no slope, and the loop gain falls to about
half. The sums follow the
continuous correlation when the sample instants move across the chip, as
they do with any code Doppler. With the code rate an exact divisor of the
sample rate and no Doppler, they follow a staircase of it instead.

TRK and RECFG reject 12 × *d*\ :sub:`1` at or above the samples per chip on
a TMBOC descriptor (``BAD_SPACING``), so every admitted spacing keeps both
taps on the BOC(6,1) main lobe. At 40 samples a chip this admits
*d*\ :sub:`1` = 0 to 3. The wider spacings are rejected for these reasons:

* From 1/12 to 1/6 chip the rising BOC(6,1) side lobe (slope +21) nearly
  cancels the falling BOC(1,1) flank (slope -3), and the combined slope is
  3/179 of that inside the main lobe, so σ would be about 12.
* From 1/4 chip on, the tap envelopes are at most 0.13 of the prompt,
  past 1/4 chip the slope is 19/179 of the central one, and at 13 samples
  of 40 the discriminator has a false lock point 0.11 chip from the true
  one.
* From 1/6 to 1/4 chip the slope is steep again, but at high C/N0 the code
  noise is about twice that of a spacing below 1/12 chip, and the factor
  would need a second constant (90/163 in place of 66/179). We reject these
  spacings too, so one formula covers every admitted one.

Interval changes
~~~~~~~~~~~~~~~~

The words written by an update stay in force for the interval that opens at
the dump's closing epoch, *N*\ :sub:`next` samples, and not for the
dump's own *N*. Two terms depend on that length. The proportional terms
(*g*\ :sub:`1` and *k*\ :sub:`1`) are a phase correction spread over the
next interval, so they are scaled by b = *N* / *N*\ :sub:`next`. The rate
*R* is a change of *F* per update, so it is rescaled by
a = *N*\ :sub:`next` / *N* when it is stored. In steady state *F* is the
frequency at the middle of the interval it governs, and the middle of the
next interval lies (*N* + *N*\ :sub:`next`) / 2 samples ahead, so *F*
advances by the mean of the rate before and after the rescale. *F* and *C*
are rates per sample and stay as they are, so the NCO words are continuous
across a change of tcoh or of a bandwidth.

When *N*\ :sub:`next` = *N* or *N*\ :sub:`next` = 0, a = b = (32768, -15),
which leaves every value unchanged. Otherwise, with
(*m*\ :sub:`n`, *e*\ :sub:`n`) = norm(*N*\ :sub:`next`) and
(*m*\ :sub:`c`, *e*\ :sub:`c`) = norm(*N*)::

  a = norm(rat(m_n, m_c)) ⊗ (32768, e_n - e_c - 30)
  b = norm(rat(m_c, m_n)) ⊗ (32768, e_c - e_n - 30)

A 64-bit state value *V* is multiplied by a gain (*m*, *e*) in four 16-bit
pieces, *v*\ :sub:`3` = *V*\ [63:48] signed and *v*\ :sub:`k` =
*V*\ [16\ *k* + 15:16\ *k*] unsigned for *k* = 0 to 2::

  S(V, (m, e)) = sum over k of sh(v_k · m, e + 16k)      modulo 2^64
  sh(p, s) = p << s  (s >= 0),  p >>> -s  (s < 0)

Every change of tcoh reaches the loops through *N*\ :sub:`next` of the
dump that closes at the swap epoch. A RECFG or the SYNC follow-on that
applies at an epoch ending an interval gives a normal dump with the new
*N*\ :sub:`next`, and a swap inside an interval gives a truncated dump. A
bandwidth change needs no scaling, because each update takes its gains
from the dump's own settings. TRK reseeds the state, and a swap before the
first interval of a channel opens writes no dump, so no update spans it.

A truncated dump closes an interval early at a swap, and its sums cover
only part of an interval. The loops run its update with all three
discriminators 0, so it only ends the proportional correction of the
previous update, advances *F* to the middle of the new interval, rescales
*R* to the new interval and writes the words. Without this update the
previous words would stay in force over the whole new interval, and their
proportional correction would be applied *N*\ :sub:`next` / *N* times over.

The truncated interval is *M* samples long, with *M* < *N*, so the middle of
the new interval lies only *M* + (*N*\ :sub:`next` - *N*) / 2 samples past
the middle of the old one, and *F* must advance by
*R*' (2\ *M* + *N*\ :sub:`next` - *N*) / (2\ *N*) rather than by the mean
rate. The loops take *M* from the dump's epoch time and the stored one, and
subtract from the mean-rate advance the part of the rate that the missing
*N* - *M* samples would have added::

  M = (epoch_time - E_prev) mod 2^24
  D = N - M     when TRUNCATED is set, the state was not reseeded and 0 < M < N
  D = 0         otherwise
  q = norm(rat(m_d, m_c)) ⊗ (32768, e_d - e_c - 30)      (D > 0)

with (*m*\ :sub:`d`, *e*\ :sub:`d`) = norm(*D*) and (*m*\ :sub:`c`,
*e*\ :sub:`c`) = norm(*N*), so q ≈ (*N* - *M*) / *N*. When *D* = 0 the term
S(*R*', q) below is 0, so an untruncated update is exactly as before. For
example, a bandwidth RECFG 1 ms into a 20 ms interval (*N* = 818,400,
*M* = 40,920, *N*\ :sub:`next` = *N*) advances *F* by *R*' / 20 rather than
by *R*'. On L1 at 51 Hz/s the mean-rate advance would leave *F* 0.97 Hz
high for the whole next interval.

For example, at the SYNC follow-on from T = 1 ms to 20 ms the last 1 ms
dump has *N* = 40,920 and *N*\ :sub:`next` = 818,400, which gives
a = (40961, -11) ≈ 20.0005 and b = (52430, -20) ≈ 0.0500. With the 10 Hz
PLL of the example below, *g*\ :sub:`1` = (50399, -36) becomes (40320, -40),
and a phase error of 0.1 rad corrects 0.17 degree over the 20 ms interval
rather than 3.4 degrees.

Under a constant Doppler rate a tcoh change still leaves one transient that
no phase-continuous NCO can avoid. A constant word over an interval of *T*
seconds has a mean phase error of zero only when the interval opens
ρ\ *T*\ :sup:`2` / 12 cycles behind the signal, for a rate ρ in Hz/s. A
change from *T*\ :sub:`old` to *T*\ :sub:`new` therefore starts the first new
interval with a mean error of about ρ (*T*\ :sub:`new`\ :sup:`2` -
*T*\ :sub:`old`\ :sup:`2`) / 12 cycles, which the loop then removes at its own
bandwidth. At 51 Hz/s (1 g on L1) this is 0.0016 cycle (0.6 degree) for
1 ms to 20 ms and 0.041 cycle (15 degrees) for 20 ms to 100 ms.

A truncated dump leaves a transient of the same kind. The words of the cut
interval were set for the middle of a whole one, so after a cut of
*T*\ :sub:`M` seconds out of *T*\ :sub:`N` the first new interval starts
with a further mean error of about ρ *T*\ :sub:`M` (*T*\ :sub:`N` -
*T*\ :sub:`M`) / 2 cycles. At 51 Hz/s a cut 1 ms into a 20 ms interval gives
0.174 degree, and 1 ms into a 100 ms interval 0.909 degree.

The correction table
~~~~~~~~~~~~~~~~~~~~

The table gives, for Bn·T = *i* / 32 (rows *i* = 0 to 16), the discrete-time
gains *K*\ :sub:`i` divided by (Bn·T)\ :sup:`i`, so that *g*\ :sub:`i` =
*K*\ :sub:`i` / *N*.
They start from the continuous-time designs (third order: *K*\ :sub:`1` =
2.4 ω\ :sub:`0`\ T, *K*\ :sub:`2` = 1.1 (ω\ :sub:`0`\ T)\ :sup:`2`,
*K*\ :sub:`3` = (ω\ :sub:`0`\ T)\ :sup:`3`, ω\ :sub:`0` = Bn / 0.7845; second
order: *K*\ :sub:`1` = 1.414 ω\ :sub:`0`\ T, *K*\ :sub:`2` =
(ω\ :sub:`0`\ T)\ :sup:`2`, ω\ :sub:`0` = Bn / 0.53). For each row, ω\ :sub:`0`
is scaled by the factor that makes the noise bandwidth of the discrete loop
below equal to Bn, found by bisection. Row 0 holds the continuous-time values.

The discrete loop is the filter of the next section with the NCO word taking
effect at the first sample of the next interval. The discriminator sees the
mean phase error over the interval, so with φ\ :sub:`k` the NCO phase at the
start of interval *k* and *W*\ :sub:`k` its cycles in the interval, the loop
output is φ\ :sub:`k` + *W*\ :sub:`k` / 2, and Bn·T = ½ Σ *h*\ :sub:`n`\ :sup:`2`
for the impulse response *h* from discriminator noise to that output. The
FLL, which sees the difference of successive mean phases, has the same
response as the second-order phase loop and shares its columns.

Without the correction the third-order loop of this model has 1.75 times the
commanded noise bandwidth at Bn·T = 0.2 and is unstable at 0.5.

The NCO takes an update from the first sample of the channel's next block
(see NCO updates), *L* = 1,024 - (``epoch_time`` mod 1,024) samples after
the interval opens, so the old words stay in force for the first *L*
samples. The table leaves this lag out. The lag is a delay of at most
25 µs, and what it does to the loop grows with Bn · *L* / 40.92 MHz, which
is at most 0.0008 because a bandwidth field cannot exceed 31.875 Hz. With
*L* = 1,024 in every interval, at every Bn·T up to 0.5 and the largest
bandwidth (an interval down to the shortest the specification admits,
1,023 chips at 2 samples a chip), the lag raises the noise bandwidth of the
model above by at most 0.27%, so no command is rejected for it. The
generator computes this bound and fails if it exceeds 0.5%. A large lag
only matters at a short interval with a wide loop, for example 2.88 times
Bn at Bn·T = 0.5 with 2,046 samples, but that needs Bn = 10 kHz.

Each entry is round(*c* · 2\ :sup:`14`) of the coefficient *c*, a u16. The
coefficient at index *j* is interpolated linearly between rows
*i* = *j* >> 4 and *i* + 1 with *f* = *j* mod 16. For a column with entries
*t*\ [0] to *t*\ [16]::

  v = t[i] + (((t[i+1] - t[i]) · f) >>> 4)     (i < 16)
  v = t[16]                                     (i = 16)
  coefficient = (m_v, e_v - 14)  with (m_v, e_v) = norm(v)

Interpolation between rows 1/32 apart changes no coefficient by more than
0.6% from its exact value. The generator ``dv/unit/loops/gen_gain_table.py``
writes the table below and the ROM.

.. csv-table:: Gain table (generated)
   :file: ../dv/unit/loops/loop_gain_table.csv
   :header-rows: 1

Filter update
~~~~~~~~~~~~~

With the state after any reseed::

  R'  = R + T(e_p, g3) + T(e_f, h2)
  R'' = S(R', a)
  F'  = F + T(e_p, g2) + T(e_f, h1) + ((R' + R'') >>> 1) - S(R', q)
  Wc  = ((F' + T(e_p, g1)) >>> 32) mod 2^32           new carrier word
  dW  = (Wc - W_prev) mod 2^32, read as s32
  C'  = sat(sat(C + T(e_d, k2)) + dW · carrier_ratio)  (s32 times u32)
  Wr  = clamp(sat(C' + T(e_d, k1)) >>> 32, 1, Wmax)    new code rate word
  Wmax = min(2^31 - 1, len · 2^22)
  sat(v) = clamp(v, -2^63, 2^63 - 1)

The sum *R*' + *R*'' is taken on 65 bits before the shift. Each sum inside
sat() is exact, and the product dW · ``carrier_ratio`` always fits s64.
The bits 63:32 of the saturated sum inside the clamp of *W*\ :sub:`r` are
read as s32. S(*R*', q) is
the term of Interval changes, 0 unless the dump is truncated. The state
becomes *R*'', *F*', *C*', *W*\ :sub:`prev` = *W*\ :sub:`c`, *H* = P' and
*E*\ :sub:`prev` = ``epoch_time`` mod 2\ :sup:`24`. When the interval length
does not change and the dump is not truncated, *R*'' = *R*' and *F*
advances by *R*'.
Truncation happens only where the words are formed. Because *C* accumulates the carrier word changes
times the ratio, the code rate follows the carrier as ``carrier_ratio`` ·
carrier word, as TRK sets it up, until a sum into *C* saturates. The part
of the sum beyond the limit is lost, and the DLL takes up the difference.

*W*\ :sub:`max` is the largest code rate that TRK admits, so a code period
never lasts less than a block and at most one code epoch falls in a block.
It matters only for codes shorter than 512 chips, and only the word is
limited, not *C*'. For example, a 64-chip code at 16 input samples a chip
runs at exactly len × 2\ :sup:`22` = 0x1000_0000 with no Doppler, so a DLL
correction that would raise the word writes 0x1000_0000 instead.

Saturation matters mostly at the top of the range, near half a chip a
sample. A 1,023-chip code at two input samples a chip with the word
0x7FFF_FF00 has 255 words of room, so a DLL correction of 8,900 words writes
0x7FFF_FFFF. The word falls again as soon as the DLL error turns. Note that
carrier aiding alone can reach either end. For example, with *C* at
0x7FFF_FFFF × 2\ :sup:`32` and ``carrier_ratio`` = 0x8000_0000, a carrier
step of +1,000 words saturates *C*, and the step back leaves the word at
0x7FFF_FE0B, 500 words lower than before. A ``carrier_ratio`` of
0xFFFF_FFFF with a carrier swept down by half the sample rate takes *C* to
-2\ :sup:`63`, where the word is held at 1.

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Fields
   * - NCO update
     - ``carrier_freq`` = *W*\ :sub:`c`, ``code_rate`` = *W*\ :sub:`r`, ``dump_block`` = ``epoch_time`` >> 10, ``task_id`` and ``channel`` of the dump
   * - DUMP record
     - header with the dump's channel, generation, ``epoch_time`` and flags (plus ``LOOP_SKIPPED`` when truncated), payload as in Records
   * - UPDATE record
     - header with the dump's channel, generation, ``epoch_time`` and flags, beat 2 *W*\ :sub:`c` and *W*\ :sub:`r`, beat 3 *e*\ :sub:`p` and *e*\ :sub:`f`, beat 4 *e*\ :sub:`d`, beat 5 ``dump_block`` + 1

The DUMP record of a dump is always written before its UPDATE record.

Example
~~~~~~~

A 10 Hz PLL at T = 1 ms has *bw* = 80 and *N* = 40,920. Then
u = (33587, -37) ≈ 2.444 × 10\ :sup:`-7`, x = (41942, -22) ≈ 0.0100 and
*j* = 5, so *i* = 0 and *f* = 5. The interpolated coefficients are
P1 = (49171, -14), P2 = (56410, -15) and P3 = (64232, -15), which give
*g*\ :sub:`1` = (50399, -36), *g*\ :sub:`2` = (37003, -43) and
*g*\ :sub:`3` = (53930, -50) with *N*\ :sub:`next` = *N*. A constant phase
error of 0.1 rad is *e*\ :sub:`p` = 1043. The first update adds
T(*e*\ :sub:`p`, *g*\ :sub:`3`) = 14,062,247 state units (0.0033 word LSB)
to *R*, and T(*e*\ :sub:`p`, *g*\ :sub:`2`) = 1,235,012,128 (0.29 word LSB)
plus the new *R* to *F*. Both integrators move although neither increment
reaches one LSB of the word.

Measured loop behaviour
~~~~~~~~~~~~~~~~~~~~~~~

The noise bandwidth is measured on the RTL in closed loop. The testbench
closes the loop with an ideal NCO that applies each update *L* samples into
the next interval, as the block schedule does. It feeds a phase (or code)
error impulse of δ into the first dump of one channel and -δ into a second
channel, takes p\ :sub:`k` as half the difference of their mean NCO phase
offsets in interval *k*, which cancels the bias of the word truncation, and
takes Bn·T as ½ Σ (p\ :sub:`k` / δ)\ :sup:`2`, less the floor seen over the
last quarter of the run. δ is 0.4 cycle (or chip) unless stated. The
Bn·T = 0.01 point uses 10 Hz at T = 1 ms, and the others use T = 20 ms.
The figures come from the make targets named in the table, and the variance
figures from ``make pll-variance``.

The DLL is measured at 0.25 chip per sample with early spacings of 2 and 1
samples, so early and late are one chip and half a chip apart. Its early and
late sums follow the straight flanks of the correlation triangle, so the
discriminator stays linear over the impulse. The BOC(1,1) DLL is measured
at 40 samples a chip with early spacings of 2 and 4 samples and impulses of
0.2 and 0.16 chip, which keep the early and late taps on the main lobe.

The TMBOC DLL is measured at 40 samples a chip with early spacings of 1 and
2 samples, and its early and late sums follow the TMBOC correlation itself,
peak included. Both taps must then stay between the peak and the edge of
the BOC(6,1) main lobe, which allows impulses of at most 0.025 and
0.033 chip. A response that small stands only a few tens of word LSBs
above the truncation of the code word at 20 ms, so each figure is the mean
over eight impulses from 0.6 to 0.95 of that limit. The point at 10 Hz and 1 ms is
replaced by 31.875 Hz at 1 ms (Bn·T = 0.032), because at 10 Hz the
response comes within a few steps of the DLL quotient (see below).

The DLL at 31.875 Hz on 2,046 samples (Bn·T = 0.0016) measures 1.027 of Bn
without noise, against 1.000 to 1.003 for the same loop in real arithmetic
with lags of 0 and 1,024 samples (``make loop-response``). The difference is
in the measurement, not the loop. The DLL quotient moves in steps, because
the early and late sums are normalized to 16 bits and the quotient takes
odd values only, and the truncating shifts of the linear CORDIC pull it
toward zero by about half an LSB. At this Bn·T a noise-free impulse of
0.6 chip gives a response that peaks near a hundred LSBs of the quotient
and keeps most of its energy in a tail of a few tens, where the rounding
lowers the loop gain by a few percent and lengthens the tail. With a
received signal the noise on the discriminator is hundreds of LSBs, which
dithers the steps, so the loop runs at its linear bandwidth. The run is
therefore repeated with a code-error noise of 0.01 chip rms that is common
to both channels, so it cancels in the difference of their responses.
It gives 1.002 and 1.000 of Bn with impulses of 0.6 and 0.3 chip.

With the FLL on, the impulse of 0.1 cycle comes on the second update, so
the FLL sees the error arrive as well as leave, as it sees noise, and the
expected figure is the same loop in real arithmetic with the block lag. The
FLL's second-order columns then add to the phase loop's bandwidth. A 10 Hz
PLL with a 5 Hz FLL has a noise bandwidth of 13.0 Hz at T = 1 ms and
16.0 Hz at 20 ms in real arithmetic, against 10.0 Hz without the FLL, so
the assisted loop does not run at the PLL's Bn.

The phase continuity figures are from ``make test-loops-continuity`` and
``make test-loops-transient``. The run takes a noise-free carrier at
51 Hz/s through tcoh 1, 20 and 100 ms, with the PLL at 10 Hz and then 5 Hz
at the last change, on interval boundaries. Each change is compared with the
same run without it, over 1 s after the change and 1 s either side of it in
the reference run. ``make test-loops-truncated-swap`` runs the same carrier
through a bandwidth RECFG 1 ms into a 20 ms interval (PLL 10 to 5 Hz) and
into a 100 ms interval (5 to 4 Hz). It compares the largest phase error of
the dumps within 1 s (2 s at 100 ms) with the run without the RECFG, and the
new carrier word with the signal's frequency at the middle of the interval
that the word governs. The truncated dump's own sums are left out, because
they start ρ\ *T*\ :sup:`2` / 12 off by design.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Target
     - Measured
   * - PLL noise bandwidth at Bn·T = 0.01, 0.2, 0.5 (``make test-loops-main``)
     - within 3% of Bn
     - 1.002, 1.003, 1.001 of Bn
   * - DLL noise bandwidth at Bn·T = 0.01, 0.2, 0.5 (``make test-loops-main``)
     - within 3% of Bn
     - 1.006, 1.004, 1.000 of Bn
   * - Carrier word change over 49 updates of a held 0.1 rad error at 10 Hz, 1 ms
     - 18.1 LSB ± 1.5 (from the example above)
     - 18 LSB
   * - PLL phase-error variance, wiped pilot, T = 20 ms, 10 Hz, 25 and 30 dB-Hz
     - within 15% of (Bn / (C/N0)) · (1 + 1 / (2 · T · C/N0))
     - 6 of 8 points within the target, see below
   * - DLL noise bandwidth at Bn·T = 0.01, 0.2, 0.5, early and late half a chip apart (``make test-loops-dll-spacing``)
     - within 3% of Bn
     - 1.007, 1.002, 1.000 of Bn
   * - BOC(1,1) DLL noise bandwidth at Bn·T = 0.01, 0.2, 0.5, early spacing 0.05 and 0.1 chip (``make test-loops-boc-spacing``)
     - within 3% of Bn
     - 1.010, 1.000, 0.999 and 1.014, 0.999, 1.001 of Bn
   * - TMBOC DLL noise bandwidth at Bn·T = 0.032, 0.2, 0.5, early spacing 0.025 and 0.05 chip (``make test-loops-tmboc-spacing``)
     - within 3% of Bn
     - 1.011, 1.003, 1.003 and 1.011, 1.006, 1.000 of Bn
   * - PLL and DLL noise bandwidth with the block lag at 31.875 Hz on 2,046 samples and at 1 ms, and 10 Hz at 1 ms, without noise (``make test-loops-update-lag``)
     - within 3% of Bn
     - PLL 0.993, 1.002, 1.001, DLL 1.027, 1.004, 1.006 of Bn
   * - The same with *L* = 1,024 in every interval (``make test-loops-update-lag-worst``)
     - within 3% of Bn
     - PLL 0.995, 1.003, 1.001, DLL 1.028, 1.004, 1.006 of Bn
   * - DLL at 31.875 Hz on 2,046 samples with the block lag and a common code-error noise of 0.01 chip rms, impulses of 0.6 and 0.3 chip (``make test-loops-update-lag``)
     - within 3% of Bn
     - 1.002, 1.000 of Bn
   * - PLL 10 Hz with FLL 5 Hz, noise bandwidth at T = 1 ms and 20 ms (``make test-loops-main``)
     - within 3% of the same loop in real arithmetic
     - 13.21 Hz and 16.02 Hz, against 12.99 Hz and 16.04 Hz
   * - Carrier word after a RECFG cut 1 ms into 20 ms and 100 ms intervals, at 51 Hz/s (``make test-loops-truncated-swap``)
     - within the run without the RECFG, 0.0081 Hz and 0.0210 Hz
     - 0.0024 Hz and 0.0047 Hz (0.974 Hz and 5.04 Hz with the mean-rate advance)
   * - Largest carrier phase error after the same cuts
     - within the run without the RECFG plus 1.05 times the cut transient
     - 0.240 deg against 0.287 deg, and 1.461 deg against 2.415 deg
   * - Largest carrier phase error after tcoh 1 to 20 ms and 20 to 100 ms with PLL 10 to 5 Hz, at 51 Hz/s
     - within that of the run without the change
     - 0.63 deg against 1.64 deg, and 14.78 deg against 0.08 deg, a known issue
   * - The same, against the run without the change plus the transient of Interval changes
     - within 1.05 times the transient above the run without the change
     - 0.63 deg against 2.29 deg, and 14.78 deg against 15.50 deg

The variance run closes the loop at each of eight points: 25 and 30 dB-Hz, a
Doppler rate of 0 or -1 Hz/s, and the code either tracked by a 2 Hz DLL with
early and late one chip apart or held aligned. Each point runs 30 segments of
2,250 updates, and the first 250 updates of every segment are dropped. A
segment is a new task with its own noise, Doppler and carrier phase, so the
segments are independent and their variances serve as batch means. The ratio
of a point is the mean of its segment ratios, with a 95% interval from their
spread (Student's t), and a point meets the target only when its whole
interval lies within 15% of the formula. The run takes about 5.5 CPU-minutes.

The two points at 25 dB-Hz with the DLL closed miss the target, and they are
a known issue. The DLL leaves 0.059 chip rms of code error, which takes
0.41 dB off the prompt and raises the phase-error variance by about 10%.
With that loss taken out they come to 1.08 and 1.06, next to the held-code
points. The two points agree within their intervals, so the Doppler rate
plays no part.

.. list-table::
   :header-rows: 1

   * - C/N0
     - Doppler rate
     - DLL 2 Hz
     - code held
   * - 25 dB-Hz
     - 0
     - 1.190 (1.157 to 1.224)
     - 1.025 (1.006 to 1.044)
   * - 25 dB-Hz
     - -1 Hz/s
     - 1.160 (1.139 to 1.182)
     - 1.052 (1.028 to 1.076)
   * - 30 dB-Hz
     - 0
     - 1.085 (1.067 to 1.103)
     - 1.008 (0.982 to 1.034)
   * - 30 dB-Hz
     - -1 Hz/s
     - 1.077 (1.057 to 1.096)
     - 1.017 (0.994 to 1.040)
