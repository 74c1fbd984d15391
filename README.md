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
  tap spacing and for BPSK, BOC(1,1) or TMBOC replicas, gains derived from Bn and T up to
  Bn·T = 0.5, and updates scaled to the interval they govern, including an
  interval cut short by a swap, so tcoh and bandwidth changes keep the NCO
  words continuous.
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
| `make test` | every unit and top-level test of `dv/tests/cases/suite.txt` (directed tests, sixteen constrained-random runs on fourteen seeds, two of them drawing commands at the rate limits, the search targets), ending with `N passed, M failed` |
| `make elab` | Yosys reads the full design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy and runs its test, and runs the equivalence proof of each survivor |
| `make formal` | SymbiYosys proofs of the ingress FIFO (including progress), command queue, register push, loops dump FIFO, code memory arbiter, record path, and the sync pool's ownership and engine reads |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points |
| `make load`, `make search-targets`, `make sync-rate`, `make pll-variance`, `make test-loops-*`, `make loop-response` | the measured targets below |
| `make tb-long-sync_l5q_real`, `make tb-long-sync_e5aq_real`, `make tb-long-sync_l1c_full` | sync at real code lengths, too long for CI |
| `make synth`, `make synth-unit UNIT=<module>`, `make pnr`, `make pnr-unit UNIT=<module>` | synthesis, timing and layout on ASAP7, see `syn/README.rst` |
| `make netlist-reset`, `make netlist-test` | the synthesized top at 8 channels and 64 lanes in Icarus: reset from X, and a directed test whose transcript must match the RTL's |
| `make test-ram-tiles` | the unit tests with cycle models of the RAM macros in place of the wrappers' flop arrays (about 18 CPU-minutes, so outside `make test`) |

The test command is `make test`. CI (`.ci/run`) runs lint, elab, formal,
test, coverage and mutants. It runs the tests as `make test TB_COVERAGE=1`,
which runs the same tests on the coverage builds and leaves their data for
`make coverage COV_REUSE=1`, so every top-level test runs once. The search
and sync unit tests also run on their coverage builds there, and only the
RTL is instrumented. Compiled objects are cached with ccache, so a mutant
build compiles only what its fault changes. A mutant that survives the
first run of its test goes to its equivalence proof, and the whole test
runs only if that proof fails. The top-level models are compiled at -O2 (8 channels) and
-O1 (48 channels) and verilated with `--no-sched-zero-delay`, so a `#0`
reached at run time stops a test with a ZERODLY error. CI needs Verilator, slang, Yosys with eqy and SymbiYosys, z3,
ccache, and `FLOW_HOME` pointing at the OpenROAD flow with the ASAP7
platform.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| correlator load, 48 channels, every channel reconfigured in one block | at most 7,000 of 10,240 clocks, no block dropped | 6,545 clocks, no block dropped | `make load` |
| search lane utilization, 512 lanes, 1,023-chip code | at least 95% | 99.90% | `make search-targets` |
| search cycles against the pass formula (main passes) | within 3% | +2.33% (175,872 against 171,864, one refinement pass included) | `make search-targets` |
| secondary sync correct-acquisition rate against the NumPy model, 72 points | within 0.02 | largest difference 0.005 (15 dB-Hz, K = 3, 25 bits) | `make sync-rate` |
| PLL phase-error variance against the thermal-noise formula, 10 Hz, 20 ms, wiped pilot | within 15% | 6 of 8 points; the two 25 dB-Hz points with a 2 Hz DLL miss (see the known issues) | `make pll-variance` |
| PLL and DLL noise bandwidth at Bn·T = 0.01, 0.2 and 0.5 | within 3% of Bn | PLL 1.001 to 1.003, DLL 1.000 to 1.006 of Bn | `make test-loops-main` |
| DLL noise bandwidth, early and late half a chip apart | within 3% of Bn | 1.000 to 1.007 of Bn | `make test-loops-dll-spacing` |
| BOC(1,1) DLL noise bandwidth, early spacing 0.05 and 0.1 chip | within 3% of Bn | 0.999 to 1.014 of Bn | `make test-loops-boc-spacing` |
| TMBOC DLL noise bandwidth, early spacing 0.025 and 0.05 chip, Bn·T 0.032, 0.2 and 0.5 | within 3% of Bn | 1.000 to 1.011 of Bn | `make test-loops-tmboc-spacing` |
| PLL and DLL noise bandwidth with the one-block update lag, 31.875 Hz on 2,046 samples and at 1 ms | within 3% of Bn | PLL 0.993 to 1.002, DLL 1.004 to 1.027 of Bn without noise, DLL 1.000 and 1.002 with a 0.01 chip dither | `make test-loops-update-lag` |
| carrier word after a bandwidth RECFG cut 1 ms into a 20 ms and a 100 ms interval, 51 Hz/s | within the run without the RECFG (0.0081 Hz and 0.0210 Hz) | 0.0024 Hz and 0.0047 Hz | `make test-loops-truncated-swap` |
| handoff code phase, BPSK, sub-lane offsets | within a quarter chip | 0.136 chip at spc 1, 0.073 chip at spc 2, 0.129 chip across the code wrap (largest) | `make tb-acq_handoff_sweep1`, `make tb-acq_handoff_sweep2`, `make tb-acq_handoff_wrap` |
| line and branch coverage of the RTL | 90% | 98.3% of lines, 98.1% of branches; 322 of 534 cover-point bins hit, 123 excluded as unable to occur with a reason each | `make coverage` |
| search cost a lane, 64 to 128 lanes | at most 600 cells | 554.4 cells ((187,425 - 151,944) / 64) | `make synth-unit UNIT=ppy_search UNIT_LANES=64` and `UNIT_LANES=128` |

The FLL-assisted carrier loop has no target of its own. A 10 Hz PLL with a
5 Hz FLL measures 13.21 Hz of noise bandwidth at 1 ms and 16.02 Hz at 20 ms
(`make test-loops-main`), against 12.97 Hz and 16.04 Hz for the linearized
loop with the same gains (`make loop-response`), and both closed loops are
stable.

The sync-rate run was made before the pool-ownership assertions were added
to the sync unit's checker. The unit's logic has not changed since, and the
run was not repeated (it takes about 44 CPU-minutes).

Synthesis with the stock OpenROAD flow, slow corner, synthesized netlist
with ideal clocks and no wires, at 409.2 MHz (2,444 ps). The top level at
the layout size, `make synth-unit UNIT=ppy_top UNIT_CHANNELS=8 UNIT_LANES=64`,
took 13 minutes of synthesis at 1.1 GB on a loaded machine:

| instance | cells | area (um²) | macros | budget (cells) |
| --- | --- | --- | --- | --- |
| u_search | 125,596 | 73,120.1 | 33 | 600 a lane and 60,000 outside the lanes, so 98,400 |
| u_loops | 39,219 | 6,907.3 | 21 | 40,000 |
| u_correlator | 36,024 | 6,107.3 | 14 | 40,000 |
| u_chan_mgr | 27,557 | 4,657.2 | 7 | 30,000 |
| u_host | 23,124 | 5,510.2 | 13 | 25,000 |
| u_sec_sync | 21,975 | 6,914.7 | 12 | |
| u_code_mem | 18,597 | 28,107.5 | 38 | |
| u_ingress | 5,129 | 1,239.9 | 2 | |
| ppy_top | 297,221 | 132,564.3 | 140 | |

The worst setup slack is +449.3 ps with no failing endpoint, on a path
in the loop engine's adder into its normalize shift. The run was made on
this release's RTL. The previous release gave 297,534 cells and +491.8 ps
in the same run. At 554.4 cells a lane the search spends 35,482 cells in
its lanes and 90,114 outside them.

The full size (48 channels, 512 lanes), `make synth`, took 23 minutes of
synthesis at 2.0 GB on a loaded machine:

| instance | cells | area (um²) | macros |
| --- | --- | --- | --- |
| u_search | 368,406 | 113,245.1 | 39 |
| u_chan_mgr | 93,161 | 14,060.0 | 7 |
| u_sec_sync | 60,301 | 21,309.8 | 4 |
| u_loops | 39,229 | 8,646.1 | 15 |
| u_correlator | 35,903 | 7,239.2 | 10 |
| u_host | 22,815 | 5,494.7 | 13 |
| u_code_mem | 18,561 | 28,105.0 | 38 |
| u_ingress | 5,396 | 1,269.2 | 2 |
| ppy_top | 643,772 | 199,369.0 | 128 |

The worst setup slack is +514.7 ps with no failing endpoint, on a path
from the code memory's primary streamer into its host write ready, and
the crossing bounds hold with the slacks of the ingress table below. The
previous release gave 641,656 cells and +500.8 ps. A second `make synth`
of the same RTL gave the same figures in 32 minutes of synthesis on a
machine shared with layout runs, and the layout settings do not enter
synthesis. Both top-level runs were made on this release's RTL. The
search, channel manager and sync unit did not change, so their
differences between the runs come from the flow alone.

Units on their own:

| unit | size | worst setup slack | cells | make target |
| --- | --- | --- | --- | --- |
| ppy_correlator | 8 channels | +922.0 ps | 35,607 | `make synth-unit UNIT=ppy_correlator UNIT_CHANNELS=8 UNIT_LANES=64` |
| ppy_loops | 8 channels | +619.0 ps | 39,053 | `make synth-unit UNIT=ppy_loops UNIT_CHANNELS=8 UNIT_LANES=64` |
| ppy_loops | 48 channels | +643.9 ps | 39,024 | `make synth-unit UNIT=ppy_loops` |
| ppy_host | 8 channels | +923.2 ps | 22,933 | `make synth-unit UNIT=ppy_host UNIT_CHANNELS=8 UNIT_LANES=64` |
| ppy_chan_mgr | 8 channels | +432.3 ps | 27,661 | `make synth-unit UNIT=ppy_chan_mgr UNIT_CHANNELS=8 UNIT_LANES=64` |
| ppy_chan_mgr | 48 channels | +450.9 ps | 93,566 | `make synth-unit UNIT=ppy_chan_mgr UNIT_CHANNELS=48 UNIT_LANES=64` |
| ppy_search | 64 lanes | +492.5 ps | 151,944 | `make synth-unit UNIT=ppy_search UNIT_LANES=64` |
| ppy_search | 128 lanes | +393.9 ps | 187,425 | `make synth-unit UNIT=ppy_search UNIT_LANES=128` |

The correlator and 8-channel loops rows are of this release's RTL. The
correlator row includes the clock gates of the wipe, carrier table index
and tap sums between slot groups. A run of the previous release without
the gates gave 35,289 cells and +913.9 ps against 35,634 cells and
+921.2 ps with them, so the gates cost 345 cells (1%) with the flop count
unchanged; we have not found where the combinational cells come from. The
two search rows are of the lane array with the power banks in macros, but before the rest of the search was cut down, so they
serve for the cost of a lane only. On the current search RTL the 64-lane
run gives 126,019 cells and +769.1 ps, against 125,183 cells and +482.8 ps
for the search before the ACQ rate check, whose worst path was the
coherent interval product of the command checker. The rate check forms
that product on its own registered multiplier. The 48-channel loops run
and the two channel manager runs predate the TMBOC changes, which add one
constant to the loops and one flop a channel to the manager, and the
48-channel loops run also predates the saturating code rate additions.

`make pnr` lays out the whole top at the layout size of 8 channels and 64
lanes, so every unit is placed and routed in one layout from the one config
and SDC. It does not pass yet (see the known issues). `syn/README.rst`
explains the floorplan and clock-tree settings.

Two units have also been taken through layout on their own, from the same
config and SDC, each routed with no router DRC violation:

| unit | cells after layout | setup slack, slow / fast | hold slack, slow / fast | peak memory | wall time | make target |
| --- | --- | --- | --- | --- | --- | --- |
| ppy_ingress | 6,003 | +700.3 / +1,241.0 ps | +13.0 / +11.9 ps | 2.6 GB | 19 minutes | `make pnr-unit UNIT=ppy_ingress` |
| ppy_sec_sync | 26,643 | +990.6 / +1,364.8 ps | +75.0 / +1.9 ps | 9.4 GB | 3 hours 5 minutes | `make pnr-unit UNIT=ppy_sec_sync` |

In the ingress layout all 6,188 nets are routed. Its clock domain crossings
run under the bounds that `syn/README.rst` describes, with these worst
slacks:

| crossing | maximum delay | slack after `make synth-unit UNIT=ppy_ingress` | slack after `make pnr-unit UNIT=ppy_ingress`, slow / fast |
| --- | --- | --- | --- |
| FIFO storage into `core_sample` | 2,444 ps | +2,133.0 ps | +2,113.3 / +2,288.9 ps |
| write pointer into its first synchronizer flop | 2,444 ps | +2,278.9 ps | +2,272.8 / +2,368.8 ps |
| read pointer into its first synchronizer flop | 24,438 ps | +24,271.0 ps | +24,258.9 / +24,356.6 ps |

Both ingress runs shared the machine with other builds. The sync unit has
only `core_clk`, so the crossing bounds do not apply to it, and its run was
not repeated. It ran on a loaded machine and needed 4,172 hold buffers on
its input paths (see `syn/README.rst`). Its setup figures were read by an
earlier report that gave each clock the slack of the last path group ending
on it rather than the worst, which after layout can be the reset recovery
group, so its worst setup slack may be lower than listed. Laid out alone,
the code memory, the host and the channel manager stopped in clock-tree
synthesis, see the known issues. Neither unit layout above was repeated
after the layout settings changed.

The synthesized top at 8 channels and 64 lanes also runs in Icarus with the
platform's RVT cell models and our own RAM macro models, with zero delays.
`make netlist-reset` starts every state at X, releases both resets, and
checks the 9 control outputs (every AXI valid and ready, and irq) at every
clock for 500 clocks, and the 13 payload outputs whenever their valid is
high. No X was found (about 2 minutes, 3.2 GB). `make netlist-test` runs a
directed test on the same netlist: register writes and reads over
AXI4-Lite, three command pushes and their acknowledgment records written
through the AXI4 master, and 12,010 clocks past the first block. Its
transcript matched the same testbench on the RTL in Verilator line for
line, clock stamps included (85 lines, about 18 minutes). Both ran on the
netlist of this release's RTL from the run in the first table above, and
both run outside CI.

## Known issues

- The search outside its lanes is about 90,100 cells at 8 channels and 64
  lanes against 60,000, after a second attempt that moved its queues, result
  values, power banks and snapshot halves into RAM macros and shared its
  adders. Every other budget of that size is met. The channel manager at 48
  channels is 92,816 cells in the full-size run, because its per-channel
  control state is in flops.
- `make pnr` does not pass yet. At 8 channels and 64 lanes the synthesized
  top is 297,221 cells with 140 RAM macros. The layout of this release was
  stopped in clock-tree synthesis, 2 hours 20 minutes after its floorplan
  began on eight cores shared with other builds, while the flow's hold
  repair was still at work. Global and detailed routing and the routed
  timing report at both corners were not reached, so no routed figure
  exists. Floorplanning took 8 minutes and placement 89. After the clock
  tree, the flow's setup repair left 22 endpoints at up to -9.8 ps (103.6 ps
  in all), in the search's replica units, with placement wire estimates.
  The hold repair had reached -1,347 ps on the host's input registers from
  12,980 failing endpoints when the run was stopped, before the second
  hold repair that the config adds. Under the previous settings (40%
  utilization, 0.55 density, 2 um halos, default clock tree) `make pnr`
  failed in global routing with 880 overflows after five hours. A run of
  the same flow steps with the present floorplan and the former clock-tree
  settings, stopped after global routing, routed with no overflow. A full
  layout at this size takes well over six hours on these machines.
- Layout unit by unit (`make pnr-unit`) stops in clock-tree synthesis in
  three units, each time in the hold repair of paths from input ports that
  the SDC lets arrive 30 ps after the ideal clock edge while the unit's
  registers are clocked through the tree several hundred ps later. The
  code memory failed twice (3,680 endpoints, worst -624 ps; with the buffer
  limit raised to 60% in a trial flow setting, not kept, 8,803 buffers could
  not be placed). The host (3,853 endpoints, 6,161 buffers inserted, -153.5
  ps left) and the channel manager (2,554 endpoints, 6,029 buffers, -143.2
  ps left) failed once each when the flow's buffer limit was reached. Giving
  the ports' minimum delays the clock latency of the neighbouring unit would
  change a constraint and has not been done. These runs predate the
  present floorplan and clock-tree settings and the second hold repair, and
  were not repeated. The correlator, loops and search have not been laid
  out on their own, only inside `make pnr`, which has not completed.
- CI does not fit 60 minutes on two cores. On eight cores shared with two
  layout runs, on a clean clone with an empty compiler cache and an empty
  HOME, `.ci/run` passed in 44 minutes: lint 52 s and elab 54 s (side by
  side), formal 52 s, test with its coverage builds 1,980 s, coverage 6 s,
  mutants 519 s, with 178 CPU-minutes in all, so two cores would need
  well over 80 minutes. On the same machine without other work the
  previous release took 21 minutes, and an earlier run of
  `taskset -c 0,1 bash .ci/run` had spent 89 minutes when its mutant step
  began. Of a top-level test's time about 80% is the RTL's own evaluation.
- PLL variance at 25 dB-Hz with a 2 Hz DLL is 1.190 (95% interval 1.157 to
  1.224) and 1.160 (1.139 to 1.182) times the formula against a 15% limit,
  at Doppler rates of 0 and -1 Hz/s (`make pll-variance-point0` and
  `make pll-variance-point2`, listed as the known failures
  `pll_variance_point0` and `pll_variance_point2`). The DLL leaves 0.059
  chip rms of code error, which takes 0.41 dB off the prompt. The six other
  points pass (`make pll-variance-main`).
- Across a tcoh change from 20 to 100 ms at 51 Hz/s the carrier phase error
  reaches 14.78 degrees, against 0.08 degrees in the same run without the
  change (`make test-loops-continuity-100ms`, the known failure
  `loops_continuity_100ms`). This is the transient ρ (T_new² - T_old²) / 12
  of a carrier NCO whose frequency is constant over an interval, and the check
  against that transient (`make test-loops-transient`) passes. With a
  constant frequency over each interval, a loop that holds every dump's mean
  phase error at zero reverses the start-of-interval deviation at each
  interval instead of removing it, so no choice of the updates around the
  change keeps every dump within the run without it. A feed-forward from the
  rate estimate could at best halve the peak. Removing it needs a frequency
  rate in the carrier NCO applied every block, which the design does not
  have.
- `tb-loop_continuity` starts with the carrier phase aligned and compares
  the first update after each change with the run without the change.
  Because the 38 Hz/s rate is still being absorbed during its 15 ms, the
  margin adds the word's frequency lag and the reference run's spread to
  the specified transients. From those margins it catches a phase step
  above 0.18 degrees at the tcoh 1 to 20 change and 1.8 degrees at 20 to
  100. No step was injected to confirm these figures.
- TMBOC channels admit only early spacings with 12 × d1 below the samples
  per chip (d1 = 0 to 3 at 40 samples a chip). Spacings from 1/6 to 1/4 chip
  have a usable slope but are rejected, so that one σ formula covers every
  admitted spacing. The TMBOC DLL bandwidth is not measured at Bn·T = 0.01.
- The noise-free DLL measurement at 31.875 Hz on 2,046 samples reads 1.027
  to 1.028 of Bn, because its response sits within tens of steps of the DLL
  quotient's rounding. With a 0.01 chip dither common to both runs the same
  measurement gives 1.002 and 1.000 (`make test-loops-update-lag`).
- With FLL assist on, the carrier loop runs above the PLL's Bn: 13.2 Hz at
  1 ms and 16.0 Hz at 20 ms for a 10 Hz PLL with a 5 Hz FLL. The gains do
  not correct for the assist.
- `make test-ram-tiles` (the unit tests on cycle models of the RAM macros)
  takes about 18 CPU-minutes and is not in `make test`. Only
  `make test-ram-wrappers` is. The proofs still read the wrappers' flop
  models. The macro models keep the one-clock read timing but not the
  macros' delays.
- The netlist runs are zero-delay, with no SDF and no clock tree. No netlist
  test starts a search, so the lane array's gated clock is not exercised,
  and the reset check covers the top's outputs only. The Icarus macro models
  return the old word on a read and a write of one address, where the
  wrappers leave it undefined.
- The model checks command timing against the block schedule to within
  about 3 samples, but only while no OVERFLOW record waits. Near a full ring
  an acknowledgment can wait without bound, and the checks hold from below
  only. The start of the wipe's BUSY window after a sync result keeps a
  one-block margin, because the clock of the result cannot be seen at the
  ports.
- `tb-random_drop3` pushes RECFGs while the record FIFO drops, so their
  acknowledgments and SWAP records are lost, and the model follows the
  channel from later acknowledgments and generations. These RECFGs keep the
  channel's settings, because the model cannot place a swap to its exact
  epoch when every record around it was dropped, so a settings change
  inside such a stretch is not checked bit-exactly. A dropped
  acknowledgment of a TRK, STOP, SYNC or LATCH, or of a RECFG whose outcome
  depends on timing, leaves that channel unchecked until its next
  acknowledged TRK or STOP. In this seed only one channel ran during the
  stretch.
- The channel manager's unit test expects BUSY for a RECFG committed in the
  same clock as a sync result, where the specification gives OK. No suite
  seed reaches that case.
- 89 of the 411 cover-point bins that can occur are not hit (`make
  coverage`):
  - 63 SYNC bins: the result and wipe of every mid- and long-code job
    (jobs too long for the suite), the acceptance or rejection of a long
    code at every K and of a mid-length code at K of 2 to 6, a short
    code's wipe at K of 4 and 6, rejection at 5 and result at 6, and SYNC
    with an illegal K;
  - a SYNC pushed while the channel syncs (2), a `BAD_BANDWIDTH`
    acknowledgment, and a RECFG or a wipe swap at a secondary epoch on a
    group edge (2);
  - 15 reset bins: a core reset is seen only during a record burst and a
    front-end reset only during capture and search;
  - five bins of the rate-limit runs: a 64-chip and a mid-length code
    written at the limit by the loops, a TRK of a mid-length code at the
    limit, an ACQ at the edge of the Doppler word range and a rate-edge
    ACQ answered `BUSY`;
  - a windowed search at fold 1 and spc 1.

  The random runs choose their commands from what the block has answered,
  so a change in record timing sends them another way. On this release 9
  of the 16 random runs hit other bins than on the previous release, and
  11 of the bins above were hit by them there.
- `make tb-long-sync_l1c_full` (L1C pilot, 1,800-bit secondary code,
  K = 1) has not been run to completion, because the job is 18 s of signal,
  about 50 to 80 hours of simulation. `make tb-long-sync_l5q_real` (168 ms
  of signal, 43 minutes) and `make tb-long-sync_e5aq_real` (230 ms, 57
  minutes) pass.
- The code refinement at one sample a chip has about 0.11 chip of margin
  for noise. At 53 dB-Hz with nnc 2 a sweep reached 0.242 chip when noise
  flipped the sign of the refinement once. The sweeps in `make test` run at
  60 dB-Hz with nnc 4. The worked example of the code refinement in the
  microarchitecture is not run as a directed test.
- The record path proofs are bounded, because their checks compare and
  match 32-bit counts that come round again after 2³² records, so as
  written they hold only to a bound. The order check (depth 22) reaches a
  full record FIFO (step 6), both pointer wraps (steps 8 and 14) and the
  RING_DONE wrap (step 20). The payload check runs at depth 15 twice: with
  a 4-slot ring it reaches the full FIFO and both pointer wraps (step 14),
  and with a 2-slot ring (`host_records:payload_ring2`) the full FIFO, the
  write pointer wrap (step 8) and the RING_DONE wrap (step 14).
- The command queue payload proof at 16 entries (`cmd_queue:payload`,
  k-induction) has slot-content invariants with no Verilator counterpart,
  because the host build keeps the queue entries in the macro model. The
  pointer invariants that the proof uses are checked in simulation.
- The proof that the sync engine reads only regions it owns
  (`sec_sync_pool:reads`, k-induction) takes the seven pool ownership
  properties as assumptions, which `sec_sync_pool:ownership` proves
  unbounded. No proof or cover sees the pool operation FIFO full, because
  prompts three clocks apart drain it first.
- The equivalence proof of mutant M31 uses eqy's sat strategy, which has
  reported a registered change as equivalent in the sync engine's proofs.
  It has no control fault yet.
- `make tb-lint` (Verilator `-Wall` on the testbench) reports 72 warnings
  in the testbench. It is not part of CI, and the block's own lint is
  clean.
- Mutant M23 (a reset value in the search replica) cannot be seen at the
  search's ports and is caught by a reset-state check of internal signals in
  `test-search`. The proof of M21 covers 8 channels, not 48.
- A sample offered in the two front-end clocks after a core reset is
  asserted is lost without a gap mark.
- A handoff correction of more than one code period cannot occur, because
  TRK rejects a code rate above len × 2²² with `BAD_RATE`, which limits the
  correction to about 3% of a period.
- The search cycle target is met at the measured setting (`make
  search-targets`: 1,023 chips, spc 2, 21 bins, +2.33%), but the part of
  a search that the pass formula does not count (the refinement pass of
  *N* samples and the drains, about 4,000 clocks there) is a fixed cost. By
  the specification's cycle figures, not measured, a search at spc 1 with
  21 bins comes to about +6.5% and one with 9 bins to about +15%.
- The specification gives the search's cycle count and the post-pass
  timing only approximately, and does not give the fields of a truncated
  REC_ACQ other than its flag and invalid peaks, nor the fields of an
  invalid peak. It says that ABORT stops a search in its own clock, where
  the design acts two clocks after the search takes it, and defines a
  sample gap's effect on a running search only in its passes. A model
  written from it cannot predict these bit for bit. The testbench's model
  checks the cycle count within a window and, in a truncated record, only
  that no peak is valid.
- Secondary correlation takes ceil(Ns / 16) × (Ns + 16) clocks, 205,208 for
  1,800 bits, where the plan counted Ns² / 16 (202,500).
- The specification does not say whether a running channel's old task
  writes a last dump when its closing code epoch is the first sample of the
  block in which a TRK starts the new task. No test places an epoch there.
- The ingress FIFO-full path cannot be reached from the ports.
- The search's answer to a handoff lookup by tag comes from a RAM through a
  select, so it is one more search output that is not driven straight from a
  register (listed under Interfaces between units in the microarchitecture).
