# Bluegrass-TLB

Bluegrass-TLB is a shared Sv39 address-translation block for a dual-core RISC-V application
processor. It serves four translation ports (fetch and data of two harts), each with its own
micro-TLB, in front of one set-associative shared TLB in SRAM, a walk cache and one or two
page-table walkers that read PTEs over a read-only AXI4 port. An ordering engine applies
SFENCE.VMA from either hart to every structure, and a Q-Channel lets the power controller stop
the block when it is idle. The RTL is SystemVerilog and targets ASAP7 at 333 MHz.

```
             hart 0                               hart 1
   fetch   data   satp  fence            fetch   data   satp  fence
     |       |      |     |                |       |      |     |
 +---v---+---v---+  |     |            +---v---+---v---+  |     |
 |port 0 |port 1 |<-+     |            |port 2 |port 3 |<-+     |
 | uTLB  | uTLB  |        |            | uTLB  | uTLB  |        |
 +---+---+---+---+        |            +---+---+---+---+        |
     |  misses  |         |                |  misses  |         |
 +---v----------v---------|----------------v----------v----+    |
 |                  miss tracker (one slot per port)       |    |
 |    merge, walker allocation, permission check, fan-out  |    |
 +------+-----------------------+------------------+-------+    |
        | lookup                | probe            | start      |
 +------v---------+      +------v------+     +-----v------+     |
 |  shared TLB    |      | walk cache  |     | walker 0/1 |     |
 |  SRAM + flops  |<-----+-------------+-----+ PTE checks |     |
 +------^---------+  install             install     |          |
        |                                      +-----v------+   |
 +------+----------------------------------+   |  AXI read  |===> m_axi_ar / m_axi_r
 | ordering engine: epoch, invalidation,   |<--+------------+   |
 | replay, done to each hart               |<-------------------+
 +-----------------------------------------+
 | Q-Channel: close ports, accept or deny, wake clear  | <=> qreq_n qaccept_n qdeny qactive
 +-----------------------------------------------------+
```

## Features

- Four ports with valid/ready requests and in-order responses, one request per cycle per port
  on micro-TLB hits, and hits on one port proceeding under a miss on another.
- Micro-TLBs of 4 or 8 entries per port, looked up in the request cycle, with a satp copy and
  the refill rule that keeps a stale translation out after a satp change.
- Shared TLB of 32 x 4 or 128 x 4 entries in one SRAM word per set, holding 4 KiB, 64 KiB
  (Svnapot), 2 MiB and 1 GiB pages with ASID tags, global entries, PLRU replacement, overlap
  invalidation on install, and a hart mask so that ASIDs stay local to a hart.
- Walk cache of 8 or 16 non-leaf PTEs, so a walk usually reads one PTE.
- One or two walkers (Sv39, Svnapot, Svade) with every PTE check of the privileged
  specification, AXI errors as access faults, and identical misses from both harts merged.
- Every SFENCE.VMA form from either hart, fences from both harts at once, fences racing
  walks, satp changes, and a bound on how often a request is replayed.
- AMBA Q-Channel with deny while busy, wake clear, and a combinational QACTIVE that works with
  the clock stopped.
- Passthrough for M mode and Bare.

The interface is specified in [Bluegrass-TLB interface](doc/interface.rst), the
microarchitecture in [Bluegrass-TLB microarchitecture](doc/architecture.rst), the fence and
replay rules and their Murphi models in [Ordering and replay](doc/ordering.rst), and the
plan's review in [Design review](doc/design_review.rst). Software encodings are in
[include/bg_tlb.h](include/bg_tlb.h).

## Builds

| parameter | small | large |
|---|---|---|
| `UTLB_ENTRIES` (per port) | 4 | 8 |
| `STLB_SETS` x `STLB_WAYS` | 32 x 4 | 128 x 4 |
| `WC_ENTRIES` | 8 | 16 |
| `NUM_WALKERS` | 1 | 2 |

`rtl/bg_small.f` and `rtl/bg_large.f` list the sources and set these parameters on
`bg_tlb_top`. `rtl/bg_check.f` adds the bound checker modules for simulation.

## Use

The test command, which CI runs, is

```
make lint elab test coverage formal mutants
```

| target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on each build, waivers in `rtl/bg_lint.vlt` |
| `elab` | Yosys (read_slang) on each build: no latch outside the clock gate, no loop, no undriven or multiply driven net |
| `test` | pytest over `dv/`: unit testbenches of the shared TLB and the walker, the reference model's own tests, every top-level test on both builds, and the QEMU cross-check (`JOBS` sets the pytest-xdist workers) |
| `coverage` | every top-level and unit test again in coverage builds, plus ten seeds each of `RandomTrafficTest` and `FenceRandomTest` on both builds; line, branch and cover-point report |
| `formal` | the SymbiYosys jobs in `dv/formal`, one target `formal-<job>` each |
| `mutants` | every row of `dv/mutants/mutants.csv` applied to a copy and run against its test |
| `qemu` | the QEMU cross-check alone |
| `soak` | `RandomTrafficTest` and `FenceRandomTest` on the further seeds of `dv/tests/cases/soak.json`, both builds (outside CI) |
| `model` | the two Murphi models with rumur (outside CI) |
| `synth` | OpenROAD flow synthesis and slow-corner timing of each build, with `scripts/flow_report.py` (needs `FLOW_HOME`) |
| `pnr` | the whole OpenROAD flow with timing at both corners and the flow report (needs `FLOW_HOME`, outside CI) |
| `gates` | the synthesized netlist of each build from X in Icarus, and `LatencyTest` on it in Verilator (needs `make synth` first, outside CI) |
| `gates-routed` | the same two checks on the routed netlist of each build (needs `make pnr` first, outside CI) |

Python packages (cocotb 2.1.0, pyuvm 5.0.0, cocotbext-axi 0.1.28, pytest, pytest-xdist) are
installed by `.ci/run` into `build/venv`. Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys with Yices, eqy (for the one equivalent mutant), Icarus Verilog and the OpenROAD
flow scripts must be on the machine, and rumur for `make model`. The QEMU cross-check needs
the Debian packages qemu-system-riscv and gcc-riscv64-unknown-elf.

The requirements ask for Spike to cross-check the reference model. Spike is not served by any
package registry available to this project, so the nearest served tool stands in for it:
QEMU's riscv64 system emulator runs the project's own S-mode and U-mode programs (in
`dv/qemu`) on the virt machine with Svade behaviour and Svnapot off, over page tables from the
same generator the top-level tests use, and every translation and fault cause is compared with
the reference model. Svnapot cases are checked against the model alone.

## Verification

The transaction-level reference model (`dv/model/bg_model`) and the top-level testbench
(`dv/top`) were written from the documents and the top-level ports without reading the RTL
bodies. The testbench drives all four ports with random gaps and response backpressure, both
satp registers and both fence ports, and serves PTEs from a cocotbext-axi memory with fixed or
random latency, SLVERR and DECERR words, held ARREADY, and R beats of the two IDs out of order
with RVALID gaps. Every response is checked against the model for order, exactly-one delivery,
translation or fault, fence ordering and the response bound. Every test starts from random
initial state (`+verilator+rand+reset+2`) with the bound checker assertions on. Every test
uses fixed seeds, and the settings of the tests are in `dv/tests/cases`. The test plan, the
proofs, the coverage rules and the activity trace are in
[Verification](doc/verification.rst).

## Measured results

Figures from `make test` (both builds, random initial state, assertions on), `make coverage`,
`make soak`, `make formal`, `make mutants`, `make model`, `make synth`, `make gates`,
`make pnr` and `make gates-routed`.
Latencies are in cycles from the cycle the request or fence is presented with ready high, and
the memory returns each R beat 20 cycles after the AR transfer.

| figure | target | small | large | make target |
|---|---|---|---|---|
| micro-TLB hit latency | 1 | 1 | 1 | `test` (`LatencyTest`) |
| shared-TLB hit latency | 3 | 3 | 3 | `test` (`LatencyTest`) |
| three-level walk, uncontended | 70 | 66 | 66 | `test` (`LatencyTest`) |
| three-level walk, four ports missing in one cycle, requests that find a walker or an equal walk | 70 | 66 | 67 | `test` (`LatencyTest`) |
| four different pages missed in one cycle, each response | none | 66, 134, 202, 249 | 66, 67, 134, 135 | `test` (`LatencyTest`) |
| micro-TLB hits per cycle per port | 1 | 1.00 | 1.00 | `test` (`LatencyTest`) |
| global fence, no walk in flight | 4 | 2 | 2 | `test` (`FenceLatencyTest`) |
| ASID-only fence, no walk in flight | sets + 4 (36, 132) | 35 | 131 | `test` (`FenceLatencyTest`) |
| vaddr fence, no walk in flight | interface bound | 4 | 4 | `test` (`FenceLatencyTest`) |
| worst response under back-to-back fences from both harts | bound `B` of the interface (2,104, 2,488) | 290 | 398 | `test` (`FenceStormTest`) |
| walk-cache reuse: PTE reads per miss in a walked 2 MiB region | 1 | 1 | 1 | `test` (`WalkCacheReuseTest`) |
| Q-Channel accept after QREQn falls, idle block | none | 4 | 4 | `test` (`QChannelIdleTest`) |
| shared-TLB and walk-cache read fraction, two-hart trace | 0.15 at most | 0.0025 | 0.0022 | `test` (`ActivityTest`) |
| cycles with an SRAM, walker, walk-cache or AR enable high while idle or stopped | 0 | 0 | 0 | `test` (`ActivityTest`) |
| line coverage of the shipped RTL | 90 % | 99.2 % (847/854) | 99.2 % (854/861) | `coverage` |
| branch coverage of the shipped RTL | 90 % | 99.7 % (351/352) | 100.0 % (356/356) | `coverage` |
| test-plan cover points hit | all | 69 of 69 | 70 of 70 | `coverage` |
| formal jobs | every job PASS | 13 of 13 PASS: 10 unbounded (7 by k-induction, 3 by PDR), 2 bounded at 32 and 26 cycles, 1 cover reached at step 17 | | `formal` |
| response bound at the `progress` sizes (one walker), from the unit bound proofs | 652 cycles | 640 cycles, with one case left out (see known issues) | | `formal` (`*_bound` jobs) |
| mutants | 30 rows, each killed, proved equivalent or waived (at most 2) | 28 killed, 1 proved equivalent with eqy, 1 waived | | `mutants` |
| message model (`bg_fence_msg`) | no error, under 5 min | 4,016,066 states, no error, 236 s | | `model` |
| pipeline model (`bg_stlb_pipe`) | no error, under 5 min | 3,596 states, no error | | `model` |
| QEMU cross-check | no disagreement | 6,157 accesses, none | | `test` (`dv/qemu`) |
| further seeds of `RandomTrafficTest` (1001 to 1510) and `FenceRandomTest` (2001 to 2150) | no failure | 660 of 660 pass | 660 of 660 pass | `soak` |
| random resets under traffic | no failure | 180 resets, pass | 180 resets, pass | `test` (`ResetRandomTest`) |
| cells after synthesis | none | 33,838 | 57,741 | `synth` |
| cell area after synthesis (um2) | none | 5,299.0 | 10,146.3 | `synth` |
| worst setup slack after synthesis, slow corner, 3.0 ns | 0 or more | +898.7 ps | +898.7 ps | `synth` |
| worst setup slack after layout, WC and BC, 3.0 ns | 0 or more | +579.4 ps, +862.2 ps | not finished | `pnr` |
| worst hold slack after layout, WC and BC | 0 or more | +49.0 ps, -0.07 ps (missed) | not finished | `pnr` |
| router DRC violations, unrouted nets | 0, 0 | 0, 0 | not finished | `pnr` |
| ports with separate minimum and maximum delays | every port but `clk` | 831 of 831 | not finished | `pnr` |
| cells after layout without fill and tap cells (timing repair buffers among them) | none | 37,045 (6,381) | not finished | `pnr` |
| core utilization, die | none | 43.3 %, 117.64 x 117.64 um | not finished | `pnr` |
| synthesized netlist from X in Icarus: every control output known after reset | known | pass | pass | `gates` |
| synthesized netlist under `LatencyTest` | pass | pass, same figures as RTL | pass, same figures as RTL | `gates` |
| routed netlist from X in Icarus: every control output known after reset | known | pass | not run | `gates-routed` |
| routed netlist under `LatencyTest` | pass | pass, same figures as RTL | not run | `gates-routed` |

`make pnr` runs the small build whole. The large build is past 40,000 cells, so its layout
runs at reduced sizes from the same config and SDC (`LAYOUT_SIZES_large` in the Makefile): its
two walkers and 16-entry walk cache with the small build's 4-entry micro-TLBs and 32-set shared
TLB. Whether the whole large build would fit this machine's 24 GiB was not measured, because
its detailed router could not run beside the small build's. Both layouts above ran on the RTL
and flow config of this commit.

The small layout misses the hold target by 0.07 ps at the fast corner, on the write data of one
shared-TLB SRAM slice, whose clock arrives 53 ps after the register clock. The flow repairs hold
with no margin before detailed routing, and the routed parasitics moved this path just below
zero. An earlier RTL (commit aa006e4) passed every layout check with the same config, at
+0.05 ps. The large layout was still in detailed routing, at 13 router violations, when this commit was made. Neither
build has therefore passed `make pnr` on this RTL, and this commit is not named a release.

The worst setup path after layout is the combinational path from `fence_valid` to `qactive`.
Most of the timing repair buffers fix hold on input paths, because the input minimum delay
(100 ps) is shorter than the clock insertion delay after the clock tree.

## Known issues

Each line is a test that fails, a target that is missed, a check that was not run, or a
limit of a measurement, with its reason. No test of the suite fails at this commit, so
`dv/known_issues.py` lists none.

| item | reason |
|---|---|
| small layout hold at BC | Missed after two layout runs of the small build: +0.05 ps (passed) on the RTL of commit aa006e4 and -0.07 ps at the fast corner on this RTL, on one shared-TLB SRAM write-data pin. The flow repairs hold with no margin before detailed routing. A hold slack margin for that repair (`HOLD_SLACK_MARGIN` in `syn/flow.mk`) is the fix to try, and has not been run. |
| large layout not finished | Two runs of the reduced-size layout (`LAYOUT_SIZES_large`, 41,922 cells after synthesis) did not finish detailed routing within a session. The second shared the machine and its memory with the small build's router and was down to 13 router violations in its late iterations when this commit was made. Its best figures are after global routing, on this RTL: worst setup slack +456.1 ps at WC, worst hold slack +6.5 ps at BC. The large build has no routed figures, and the whole large build (about 58,000 cells) has not been laid out. |
| response bound proved in pieces | The `*_bound` jobs add unit bounds up to 640 cycles at the `progress` sizes with one walker, a memory that answers within 2 cycles and responses taken at once. They leave out a lookup answered in the cycle in which a walk of the same page ends: the slot then looks up again, and nothing in the miss tracker limits how often (the `progress_repeat` cover shows it three times). On the whole block each repeat needs another walk of the same page to end in that cycle, but no proof bounds the repeats. Two walkers and the build sizes are checked in simulation only, where no test has come near the bound, and the bound properties have no concurrent twin in a checker. |
| port proof at 8 entries | The `port` job runs with 4 micro-TLB entries. With 8, k-induction at depth 12 and abc pdr each ran 15 minutes without a result. |
| duplicate walks | A slot waiting for a walker can start a second walk for a page whose walk has just finished while its install is still buffered. The result is correct and only costs memory reads (counted in the read fraction above). |
| one transfer while the Q-Channel closes | `req_ready` and `fence_ready` are flops, so one request or fence can still be transferred in the first cycle the synchronized QREQn is low. The block then denies, as the interface states. |
| vaddr fence beside another fence | A fence with `use_vaddr` that runs beside the other hart's ASID-only or vaddr fence shares its scan and can take up to 2 x `STLB_SETS` + 4 cycles, as the interface states. |
| QEMU cross-check limits | Gigapages that map above QEMU's RAM are only checked to translate, since QEMU answers an access fault there, and fences are not exercised on QEMU. |
| testbench memory | EXOKAY is never returned. |
| soak seeds | Every `make soak` item starts from the same Verilator seed, so the random initial state is the same on every seed. The 660 seeds per build ran as two `make soak` runs of 390 and 270 seeds, because the list was enlarged after the first run. |
| first reset cycle | No test presents a request or fence in the first cycle of a reset. The interface note does not say whether a handshake in that cycle is a transfer. |
| interface note gaps | The note does not state whether a request replayed after a fence can be answered before that fence's `fence_done`, the order of the two `fence_done` pulses when a global fence pre-empts the other hart's ASID-only scan, or the shared-TLB hit latency when several ports look up in one cycle (only the order is stated). |
| Murphi models | The models leave out global entries, the walk cache, Svnapot and the superpage flags, and the message model has one port per hart (see Ordering and replay, What the models leave out). |
| one waived mutant | Row 24 of `dv/mutants/mutants.csv` changes logic that nothing reads in that state; the reason is in the table. |
| coverage counters | Verilator 5.052 generates no counter for the case arms of `vpn_mask` in `bg_pkg` and `vpn_part` in `bg_ptw`, so seven lines read zero in every run and count as missed. Toggle, expression and FSM coverage are not measured. |
| gate-level scope | `make gates` runs the synthesized netlists and `make gates-routed` the routed ones, with zero delay and no SDF. The routed large netlist has not been simulated, because its layout did not finish. |
