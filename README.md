# Popayan-BB

Popayan-BB is a GNSS acquisition and tracking engine for one frequency band,
written in SystemVerilog for the ASAP7 PDK at a 409.2 MHz core clock. An SoC
carries one instance per band. Samples from the RF front end are cut into
1,024-sample blocks, one time-multiplexed correlator serves every tracking
channel once per block, a lane array searches a captured snapshot in code
phase and Doppler, a shared engine finds secondary-code phases, and every
result is written as a 64-byte record into a ring in DRAM. Firmware drives the
block through AXI4-Lite registers and a command queue.

```
             fe_clk domain        core_clk domain (409.2 MHz)
 RF front  +-----------+   +----------------+    +-----------------+
 end ----->| async FIFO|-->| block buffers  |--->|   correlator    |<--------+
 2/4-bit   +-----------+   | snapshot writer|    | 48 slots x 136  |         |
                           +-------+--------+    +--+-----+-----+--+         |
                                   | snapshot       |     |     | replica    |
                           +-------v--------+  dumps|  prompts  |            |
                           |     search     |       |     |  +--v---------+  |
                           | 512 lanes, peak|       |     |  | code memory|  |
                           | list, handoff  |--+    |     |  | 512k + 96k |  |
                           +----------------+  |    |     |  +-----^------+  |
                                               |    |  +--v------+ | tables  |
                         +---------------------v+   |  | sec sync| |         |
                         |   channel manager    |<--+--| 16 MACs | |         |
                         | settings, swaps, TRK |      +----+----+ |         |
                         | handoff, SYNC steps  |<-+ loops    |    |         |
                         +----------+-----------+  | CORDIC   |    |         |
                                    | slot settings PLL/DLL   |    |         |
                                    +------------------------------+---------+
                           +-------------------------------------------------+
                           | host: AXI4-Lite registers, command queue,       |<--> AXI4-Lite
                           | dispatcher, record arbiter and FIFO, ring writer|---> AXI4 records, irq
                           +-------------------------------------------------+
```

## Features

- 48 channels (`NUM_CHANNELS`) of five complex correlators (very early,
  early, prompt, late, very late) with 32-bit carrier and code NCOs, 2- and
  4-bit samples, BPSK, BOC(1,1) and masked BOC(6,1) replicas from loaded code
  tables of up to 16,383 chips, and coherent intervals of whole code periods.
- Loops in hardware: Costas and four-quadrant PLL discriminators, FLL assist,
  normalized early-minus-late DLL with its gain corrected for the programmed
  tap spacing, gains derived from Bn and T up to Bn·T = 0.5, and updates
  scaled to the interval they govern, so tcoh and bandwidth changes keep the
  NCO words continuous.
- Reconfiguration of one channel at a code or secondary epoch while the
  others run untouched, with generations on every record, and LATCH of every
  channel on one sample.
- Search over a 1 Mbit snapshot with 512 lanes (`NUM_LANES`): fold 1, 2 and 4
  with unfolding passes, dual-sideband BPSK-like mode, code-phase windows,
  snapshot reuse, Doppler refinement, code-phase refinement to an eighth of a
  lane, a top-four peak list and TRK handoff from a result by tag.
- Secondary-code sync in hardware for codes of up to 1,800 bits, K from 1 to
  7, with the code wiped and follow-on settings applied at a secondary epoch.
- Host: 16-entry command queue, one acknowledgment per command, record ring
  with a completion pointer, overflow record, interrupts, C register header
  `rtl/ppy_regs.h`.

The ports, registers, commands and records are specified in
`doc/interface.rst`, the design is explained in `doc/microarchitecture.rst`,
and `doc/design_review.rst` lists the review findings with their tests.

## Building and testing

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size and layout-size builds |
| `make test` | every unit and top-level test of `dv/tests/cases/suite.txt` (directed tests, nine constrained-random seeds, the search targets), ending with `N passed, M failed` |
| `make elab` | Yosys reads the full design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy and runs its test, and runs the equivalence proof of each survivor |
| `make formal` | SymbiYosys proofs of the ingress FIFO (including progress), command queue, register push, loops dump FIFO, code memory arbiter, record path and sync pool ownership |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points |
| `make load`, `make search-targets`, `make sync-rate`, `make pll-variance` | the measured targets below |
| `make tb-long-sync_l5q_real`, `make tb-long-sync_e5aq_real`, `make tb-long-sync_l1c_full` | sync at real code lengths, too long for CI |
| `make synth`, `make synth-unit UNIT=<module>`, `make pnr`, `make pnr-unit UNIT=<module>` | synthesis, timing and layout on ASAP7, see `syn/README.rst` |

The test command is `make test`. CI (`.ci/run`) runs lint, elab, formal,
mutants, test and coverage. It runs the tests as `make test TB_COVERAGE=1`,
which runs the same tests on the coverage builds and leaves their data for
`make coverage COV_REUSE=1`, so every top-level test runs once. It needs
Verilator, slang, Yosys with eqy and SymbiYosys, z3, and `FLOW_HOME`
pointing at the OpenROAD flow with the ASAP7 platform.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| correlator load, 48 channels, every channel reconfigured in one block | at most 7,000 of 10,240 clocks, no block dropped | 6,545 clocks, no block dropped | `make load` |
| search lane utilization, 512 lanes, 1,023-chip code | at least 95% | 99.90% | `make search-targets` |
| search cycles against the pass formula (main passes) | within 3% | +2.33% (175,872 against 171,864, one refinement pass included) | `make search-targets` |
| secondary sync correct-acquisition rate against the NumPy model, 72 points | within 0.02 | largest difference 0.005 (15 dB-Hz, K = 3, 25 bits) | `make sync-rate` |
| PLL phase-error variance against the thermal-noise formula, 10 Hz, 20 ms, wiped pilot | within 15% | 6 of 8 points; the two 25 dB-Hz points with a 2 Hz DLL miss (see the known issues) | `make pll-variance` |
| DLL noise bandwidth, early and late one chip and half a chip apart | within 3% of Bn | 0.981 to 1.001 of Bn at Bn·T = 0.01, 0.2 and 0.5 | `make test-loops` |
| handoff code phase, BPSK, sub-lane offsets | within a quarter chip | 0.136 chip at spc 1, 0.053 chip at spc 2 (largest) | `make tb-acq_handoff_sweep1`, `make tb-acq_handoff_sweep2` |
| line and branch coverage of the RTL | 90% | 98.5% of lines, 98.0% of branches; 254 of 504 cover-point bins hit | `make coverage` |

The sync-rate run was made before the pool-ownership assertions were added
to the sync unit's checker. The unit's logic has not changed since, and the
run was not repeated (it takes about 44 CPU-minutes).

Synthesis with the stock OpenROAD flow, slow corner, synthesized netlist
with ideal clocks and no wires, at 409.2 MHz (2,444 ps). The top level at
the layout size, `make synth-unit UNIT=ppy_top UNIT_CHANNELS=8 UNIT_LANES=64`:

| instance | cells | area (um²) | macros | budget (cells) |
| --- | --- | --- | --- | --- |
| u_search | 180,078 | 68,615.4 | 64 | 60,000 outside the lanes, 600 a lane |
| u_correlator | 54,575 | 8,739.9 | 14 | 40,000 |
| u_loops | 46,538 | 7,533.4 | 13 | 40,000 |
| u_host | 40,201 | 7,736.1 | 8 | 25,000 |
| u_chan_mgr | 31,037 | 5,069.0 | 7 | 30,000 |
| u_sec_sync | 22,048 | 6,930.3 | 12 | |
| u_code_mem | 18,597 | 28,107.5 | 38 | |
| u_ingress | 5,163 | 1,244.2 | 2 | |
| ppy_top | 398,237 | 133,975.9 | 158 | |

The worst setup slack is +471.4 ps with no failing endpoint, on a path
inside the loop engine. Before this release the same run gave 502,134
cells, 144,456 um² and -502.3 ps, with 65 failing endpoints on the path from
the search into the code memory.

The full size (48 channels, 512 lanes), `make synth`, took 58 minutes of
synthesis at 2.3 GB peak memory:

| instance | cells | area (um²) | macros |
| --- | --- | --- | --- |
| u_search | 440,869 | 109,871.8 | 72 |
| u_chan_mgr | 94,347 | 14,279.6 | 7 |
| u_sec_sync | 60,301 | 21,309.8 | 4 |
| u_correlator | 54,377 | 9,876.5 | 10 |
| u_host | 43,532 | 7,890.2 | 8 |
| u_loops | 37,331 | 10,297.8 | 12 |
| u_code_mem | 18,561 | 28,105.0 | 38 |
| u_ingress | 5,396 | 1,269.2 | 2 |
| ppy_top | 754,714 | 202,899.9 | 153 |

The worst setup slack is +468.9 ps with no failing endpoint, again inside
the loop engine.

Units on their own, where they were rerun after this release's changes:

| unit | size | worst setup slack | cells | make target |
| --- | --- | --- | --- | --- |
| ppy_loops | 48 channels | +389.0 ps | 37,398 | `make synth-unit UNIT=ppy_loops` |
| ppy_chan_mgr | 8 channels | +297.1 ps | 30,693 | `make synth-unit UNIT=ppy_chan_mgr UNIT_CHANNELS=8 UNIT_LANES=64` |
| ppy_search | 64 lanes | +456.4 ps | 178,863 | `make synth-unit UNIT=ppy_search UNIT_LANES=64` |
| ppy_search | 128 lanes | +484.9 ps | 241,991 | `make synth-unit UNIT=ppy_search UNIT_LANES=128` |

The channel manager figure predates a one-line change to the generation
that its descriptor rejects carry.

One unit has been taken through layout, from the same config and SDC:
`make pnr-unit UNIT=ppy_ingress` (4,930 cells) routes with no router DRC
violation, with a worst setup slack of +1,378.6 ps at the slow corner and a
worst hold slack of +7.9 ps at the fast corner, at 3.5 GB peak memory.

## Known issues

- The second review of this release's changes found three faults in the
  loop arithmetic that are not fixed (rows R4-1 to R4-3 of the design
  review). A truncated dump advances the carrier frequency by a whole
  interval's rate, so a code-epoch RECFG inside a long interval under a
  Doppler rate steps the frequency (0.97 Hz at 51 Hz/s and tcoh 20 ms). The
  DLL spacing factor fits BPSK, so a BOC channel's code loop runs at several
  times its bandwidth at close spacings. The gain table ignores the
  one-block lag of an update, which matters at short intervals (2.88 times
  Bn at Bn·T = 0.5 with a 2,046-sample interval). Tests for these are not
  written yet.
- PLL variance at 25 dB-Hz with a 2 Hz DLL is 1.190 (95% interval 1.157 to
  1.224) and 1.160 (1.139 to 1.182) times the formula against a 15% limit,
  at Doppler rates of 0 and -1 Hz/s (`make pll-variance`, listed as the
  known failure `pll_variance`). The DLL leaves 0.059 chip rms of code
  error, which takes 0.41 dB off the prompt. The six other points pass.
- Across a tcoh change from 20 to 100 ms at 51 Hz/s the carrier phase error
  reaches 14.8 degrees, against 0.08 degrees in the same run without the
  change (`make test-loops-continuity`, the known failure
  `loops_continuity`). This is the transient ρ (T_new² - T_old²) / 12 of a
  carrier NCO whose frequency is constant over an interval, which the loop
  arithmetic states. The check against that transient
  (`make test-loops-transient`) passes. A feed-forward of the term from the
  rate estimate was not tried.
- `tb-loop_continuity` uses a 0.1 ms code and three times the bandwidths to
  fit in CI, and the loop is still pulling in during the run, so it only
  catches a step above about 41 degrees.
- The FLL-assisted PLL (10 Hz with a 5 Hz FLL) gives 8,994 Hz at 1 ms and
  41.82 Hz at 20 ms by the impulse method of `make test-loops`, the same as a
  real-arithmetic model of the filter. These cannot be the noise bandwidth
  of a working loop, so the method does not fit the FLL path and the
  assisted loop remains uncharacterized. Whether the assist is stable at
  these settings has not been checked.
- Area against the budgets at 8 channels and 64 lanes, from the top-level
  run above: the search outside its lanes (about 117,000 cells if the
  lanes take 986 cells each, against 60,000), the correlator (54,575 against
  40,000), the host (40,201 against 25,000), the channel manager (31,037
  against 30,000) and the loops (46,538 against 40,000) are over. The loops
  meet the budget on their own at 48 channels (37,398 cells), where the
  channel state is a RAM macro. The correlator and host have not been
  reworked for area yet. The lane
  array's own figure of at most 600 cells a lane (the difference of
  `make synth-unit UNIT=ppy_search` at 128 and 64 lanes over 64) is missed:
  241,991 cells at 128 lanes against 178,863 at 64 lanes give 986 cells a
  lane (about 1,770 before the lanes stopped multiplying).
- `make pnr` at 8 channels and 64 lanes was not run. The design is about
  395,000 cells there, and these machines route about 30,000 cells an hour
  and need 18 GB for 60,000, so the layout goes unit by unit with
  `make pnr-unit`. Only `ppy_ingress` has been laid out.
- CI was not timed on two cores, and it will not fit 60 minutes there: the
  top-level tests alone are about 95 CPU-minutes and the formal proofs
  about 60. On eight cores, in a run that was not timed in one piece, lint
  and elab took 1 minute each, formal 2, mutants 18 and the tests 19 with
  their models already built, and coverage under a minute.
- 250 of the 504 cover-point bins are not hit. Most are crosses that the
  plain crosses cannot exclude (an illegal SYNC length against every K, for
  example), and the rest are cases the random traffic does not reach yet,
  such as a swap at a secondary epoch that truncates an interval.
- `make tb-long-sync_l1c_full` (L1C pilot, 1,800-bit secondary code,
  K = 1) has not been run to completion, because the job is 18 s of signal,
  about 50 to 80 hours of simulation. `make tb-long-sync_l5q_real` (168 ms
  of signal, 43 minutes) and `make tb-long-sync_e5aq_real` (230 ms, 57
  minutes) pass. The tie of secondary peaks at delays 0 and N-1 is tested in
  the sync unit test only.
- The model bounds the BUSY, NOT_WIPED and SYNC_TCOH windows exactly from
  below but by 700 samples from above. The block schedule that would make
  the upper edge exact is now in the specification, but the model does not
  use it yet.
- The random runs stop ring-full stretches short of record drops, because
  the channel model cannot follow generations across a dropped SWAP record.
  Drops are covered by the directed ring tests.
- The code refinement at one sample a chip has about 0.11 chip of margin
  for noise. At 53 dB-Hz with nnc 2 a sweep reached 0.242 chip when noise
  flipped the sign of the refinement once. The sweeps in `make test` run at
  60 dB-Hz with nnc 4.
- The proofs of the record path (depth 22 for order and 12 for payload) and
  of the sync pool ownership (depth 30) are bounded. The payload check does
  not reach the read-pointer wrap and the ingress sample check (depth 21)
  does not reach the slot reuse, and both rest on other proofs.
- Mutant M23 (a reset value in the search replica) cannot be seen at the
  search's ports and is caught by a reset-state check of internal signals in
  `test-search`. The proof of M21 covers 8 channels, not 48. M31 is waived
  as equivalent by reasoning, without a proof.
- A sample offered in the two front-end clocks after a core reset is
  asserted is lost without a gap mark.
- The search's handoff correction over several code wraps has no test.
- Secondary correlation takes ceil(Ns / 16) × (Ns + 16) clocks, 205,208 for
  1,800 bits, where the plan counted Ns² / 16 (202,500).
- The ingress FIFO-full path cannot be reached from the ports.
