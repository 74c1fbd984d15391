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
  normalized early-minus-late DLL, gains derived from Bn and T up to
  Bn·T = 0.5, bumpless bandwidth and tcoh changes.
- Reconfiguration of one channel at a code or secondary epoch while the
  others run untouched, with generations on every record, and LATCH of every
  channel on one sample.
- Search over a 1 Mbit snapshot with 512 lanes (`NUM_LANES`): fold 1, 2 and 4
  with unfolding passes, dual-sideband BPSK-like mode, code-phase windows,
  snapshot reuse, Doppler refinement, a top-four peak list and TRK handoff
  from a result by tag.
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
| `make test` | every unit and top-level test of `dv/tests/cases/suite.txt`, ending with `N passed, M failed` |
| `make elab` | Yosys reads the full design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy and runs its test, and runs the equivalence proof of each survivor |
| `make formal` | SymbiYosys proofs of the ingress FIFO, command queue, register push, loops dump FIFO and code memory arbiter |
| `make coverage` | line and branch coverage of the RTL over the top-level suite and the search and sync unit tests |
| `make load`, `make search-targets`, `make sync-rate`, `make pll-variance` | the measured targets below |
| `make synth`, `make synth-unit UNIT=<module>`, `make pnr` | synthesis and timing on ASAP7, see `syn/README.rst` |

The test command is `make test`. CI (`.ci/run`) runs lint, elab, mutants,
formal and test. It needs Verilator, slang, Yosys with eqy and SymbiYosys,
and `FLOW_HOME` pointing at the OpenROAD flow with the ASAP7 platform.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| correlator load, 48 channels, every channel reconfigured in one block | at most 7,000 of 10,240 clocks, no block dropped | 6,545 clocks, no block dropped | `make load` |
| search lane utilization, 512 lanes, 1,023-chip code | at least 95% | 99.90% | `make search-targets` |
| search cycles against the pass formula (main passes) | within 3% | +2.22% (175,680 against 171,864, one refinement pass included) | `make search-targets` |
| secondary sync correct-acquisition rate against the NumPy model, 72 points | within 0.02 | largest difference 0.005 | `make sync-rate` |
| PLL phase-error variance against the thermal-noise formula, 10 Hz, 20 ms, wiped pilot | within 15% | 7 of 8 points; 25 dB-Hz with a 2 Hz DLL at 1.217 times | `make pll-variance` |
| line and branch coverage of the RTL | 90% | 82.7% of lines, 78.5% of branches | `make coverage` |

The sync-rate figure was measured before the sync unit learned the start
rule by generation, which did not change its arithmetic, and was not rerun.

Synthesis with the stock OpenROAD flow, slow corner, synthesized netlist
with ideal clocks and no wires, at 409.2 MHz (2,444 ps):

| unit | worst setup slack | cells | area (um²) | make target |
| --- | --- | --- | --- | --- |
| ppy_ingress | +873.8 ps | 4,930 | 1,212.6 | `make synth-unit UNIT=ppy_ingress` |
| ppy_code_mem | +140.6 ps | 18,628 | 28,110.8 | `make synth-unit UNIT=ppy_code_mem` |
| ppy_correlator | +717.9 ps | 53,039 | 9,728.9 | `make synth-unit UNIT=ppy_correlator` |
| ppy_loops | +658.6 ps | 74,802 | 14,464.0 | `make synth-unit UNIT=ppy_loops` |
| ppy_host | +717.4 ps | 38,829 | 7,659.1 | `make synth-unit UNIT=ppy_host` |
| ppy_sec_sync | +989.2 ps | 59,782 | 21,272.7 | `make synth-unit UNIT=ppy_sec_sync` |
| ppy_chan_mgr | +249.2 ps | 125,224 | 18,066.0 | `make synth-unit UNIT=ppy_chan_mgr` |
| ppy_search at 64 lanes | +366.1 ps | 214,490 | 72,322.4 | `make synth-unit UNIT=ppy_search UNIT_LANES=64` |

`make synth` of the whole full-size design passed the flow's memory check
and was still mapping when this release was cut, so it has no figures yet.
`make pnr` was not run (see the known issues).

## Known issues

- PLL variance at 25 dB-Hz with a constant Doppler and a 2 Hz DLL is 1.217
  times the formula against a 15% limit (`make pll-variance`, listed as the
  known failure `pll_variance`).
- Coverage is 82.7% of lines and 78.5% of branches against 90%. The search
  post-pass, lane and sequencer files are the least covered. The test plan's
  cover points are not measured, because the testbench has no covergroups.
  `make coverage` takes about 40 minutes, so CI does not run it yet.
- `make synth` of the full-size design (48 channels, 512 lanes) has no
  result yet: the run did not finish in the time available. The search
  alone is 214,490 cells at 64 lanes, so the full design is well over a
  million cells. Units are timed one at a time with `make synth-unit`, the
  search only at 64 lanes. `make pnr` was not run.
- At one sample a chip the handoff has no margin against the half-chip rule.
  Rounding to the nearest lane alone allows half a chip, and a noise-free
  sweep of the reference model reached 0.513 chip.
- A tcoh increase keeps the last update of the shorter interval in force
  through the whole first longer interval. In `tb-sync_l5q` the first 20-period
  dump after the wipe was 67 degrees off in carrier phase. The NCO words stay
  continuous, but the phase error is not free of a step.
- The top-level sync tests use short primary codes (1,023 and 256 chips), so
  "tcoh 20" and "tcoh 100" there are periods of those codes. A real-length
  L5Q run and a full 1,800-bit L1C job were not simulated at the top level.
  The tie of secondary peaks at delays 0 and N-1 is tested in the sync unit
  test only.
- Mutant M23 (a reset value in the search replica) cannot be seen at the
  search's ports and is caught by a reset-state check of internal signals in
  `test-search`. The proof of M21 covers 8 channels, not 48.
- The formal proofs shrink data to one-bit markers in their bounded parts,
  and the bounded depths do not reach a full queue or pointer wrap, which
  rest on the unbounded proofs. There is no progress proof of the ingress
  FIFO.
- A sample offered in the two front-end clocks after a core reset is
  asserted is lost without a gap mark.
- The search's handoff correction over several code wraps has no test. The
  code memory cannot change to another secondary code in mid-slot while the
  code is wiped on both sides of a swap. The specified sequences never do
  this, and no assertion checks it.
- Model checks near state changes (BUSY, NOT_WIPED, SYNC_TCOH) allow a
  window of about 64 samples, so they are lenient there.
- The loops engine handles one dump at a time (about 114 clocks a dump),
  within its 10,000-clock limit. The DLL gain assumes early and late one
  chip apart, and the FLL-assisted PLL bandwidth is not characterized.
- Secondary correlation takes ceil(Ns / 16) × (Ns + 16) clocks, 205,208 for
  1,800 bits, where the plan counted Ns² / 16 (202,500).
- Host items without a test: the base and size lock while the ring is
  enabled, DECERR and EXOKAY responses, partial write strobes on
  write-one-to-clear registers, and a read and a write in the same clock.
  The ingress FIFO-full path cannot be reached from the ports.
