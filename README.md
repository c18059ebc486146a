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

The interface is specified in [doc/interface.rst](doc/interface.rst), the microarchitecture in
[doc/architecture.rst](doc/architecture.rst), the fence and replay rules and their Murphi
models in [doc/ordering.rst](doc/ordering.rst), and the plan's review in
[doc/design_review.rst](doc/design_review.rst). Software encodings are in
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
| `model` | the two Murphi models with rumur (outside CI) |
| `synth` | OpenROAD flow synthesis and slow-corner timing of each build, with `scripts/flow_report.py` (needs `FLOW_HOME`) |
| `pnr` | the whole OpenROAD flow with timing at both corners and the flow report (needs `FLOW_HOME`, outside CI) |
| `gates` | the synthesized netlist of each build from X in Icarus, and `LatencyTest` on it in Verilator (needs `make synth` first, outside CI) |

Python packages (cocotb 2.1.0, pyuvm 5.0.0, cocotbext-axi 0.1.28, pytest, pytest-xdist) are
installed by `.ci/run` into `build/venv`. Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys with Yices, Icarus Verilog and the OpenROAD flow scripts must be on the machine. The
QEMU cross-check needs the Debian packages qemu-system-riscv and gcc-riscv64-unknown-elf.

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
[doc/verification.rst](doc/verification.rst).

## Measured results

Figures from `make test` (both builds, random initial state, assertions on), `make coverage`,
`make formal`, `make mutants`, `make model`, `make synth`, `make gates` and `make pnr`.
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
| formal jobs | every job PASS | 8 of 8 PASS: 6 unbounded by induction, 2 bounded at 32 and 26 cycles | | `formal` |
| mutants | 30 rows, each killed, proved equivalent or waived (at most 2) | 28 killed, 1 proved equivalent with eqy, 1 waived | | `mutants` |
| message model (`bg_fence_msg`) | no error, under 5 min | 4,016,066 states, no error, 236 s | | `model` |
| pipeline model (`bg_stlb_pipe`) | no error, under 5 min | 3,596 states, no error | | `model` |
| QEMU cross-check | no disagreement | 6,157 accesses, none | | `test` (`dv/qemu`) |
| cells after synthesis | none | 33,838 | 57,741 | `synth` |
| cell area after synthesis (um2) | none | 5,299.0 | 10,146.3 | `synth` |
| worst setup slack after synthesis, slow corner, 3.0 ns | 0 or more | +898.7 ps | +898.7 ps | `synth` |
| worst setup slack after layout, WC and BC, 3.0 ns | 0 or more | +640.0 ps, +883.3 ps | not finished | `pnr` |
| worst hold slack after layout, WC and BC | 0 or more | +55.2 ps, +0.05 ps | not finished | `pnr` |
| router DRC violations, unrouted nets | 0, 0 | 0, 0 | not finished | `pnr` |
| ports with separate minimum and maximum delays | every port but `clk` | 831 of 831 | not finished | `pnr` |
| cells after layout (timing repair buffers among them) | none | 91,966 (6,399) | not finished | `pnr` |
| core utilization, die | none | 43.4 %, 117.64 x 117.64 um | not finished | `pnr` |
| synthesized netlist from X in Icarus: every control output known after reset | known | pass | pass | `gates` |
| synthesized netlist under `LatencyTest` | pass | pass, same figures as RTL | pass, same figures as RTL | `gates` |

`make pnr` runs the small build whole. The large build is past 40,000 cells, so its layout
runs at reduced sizes from the same config and SDC (`LAYOUT_SIZES_large` in the Makefile): its
two walkers and 16-entry walk cache with the small build's 4-entry micro-TLBs and 32-set shared
TLB. The small layout above was run on the RTL of commit aa006e4. Three changes to the RTL came
after it: the dead term of the miss tracker's retry (`bg_miss_tracker`) was removed, and the
identical-install compare of the shared TLB and the walk cache no longer compares the ASID of
two global entries. `make synth` and `make gates` ran on the RTL of this commit, and the layout
of the small build has not been repeated on it.
This commit is therefore not named a release: a release passes `make pnr` on both builds with
its own RTL.

The worst setup path after layout is the combinational path from `req_valid` to `qactive`.
The worst paths into flops end at the micro-TLB entries of the data ports, with about 718 ps
to spare at the slow corner. Most of the timing repair buffers fix hold on
input paths, because the input minimum delay (100 ps) is shorter than the clock insertion delay
after the clock tree.

## Known issues

Each line is a test that fails, a target that is missed, a check that was not run, or a
limit of a measurement, with its reason. No test of the suite fails at this commit, so
`dv/known_issues.py` lists none.

| item | reason |
|---|---|
| large layout not finished | The whole large build (about 58,000 cells) was started first and stopped before detailed routing, because its router would not fit in memory beside the small build's. The reduced-size layout (`LAYOUT_SIZES_large`, 41,922 cells after synthesis) was still in detailed routing at this commit. Its best figures, after global routing: worst setup slack +456.1 ps at WC, worst hold slack +6.5 ps at BC. The large build has no routed figures. |
| small layout on earlier RTL | The small build's layout ran on the RTL of commit aa006e4. The three later RTL changes (see the measured results) have been synthesized and timed and run at gate level, but not laid out. |
| response bound not proved | The `progress` and `progress_two_walkers` jobs check the fence bounds to a depth of 32 and 26 cycles. The response bound at their sizes is 652 cycles, beyond any depth that finishes, and induction did not converge, so the bound is checked only in simulation (every top-level test). |
| port proof at 8 entries | The `port` job runs with 4 micro-TLB entries. With 8 it did not finish in 10 minutes. |
| duplicate walks | A slot waiting for a walker can start a second walk for a page whose walk has just finished while its install is still buffered. The result is correct and only costs memory reads (counted in the read fraction above). |
| one transfer while the Q-Channel closes | `req_ready` and `fence_ready` are flops, so one request or fence can still be transferred in the first cycle the synchronized QREQn is low. The block then denies, as the interface states. |
| vaddr fence beside another fence | A fence with `use_vaddr` that runs beside the other hart's ASID-only or vaddr fence shares its scan and can take up to 2 x `STLB_SETS` + 4 cycles, as the interface states. |
| QEMU cross-check limits | Gigapages that map above QEMU's RAM are only checked to translate, since QEMU answers an access fault there, and fences are not exercised on QEMU. |
| testbench memory | EXOKAY is never returned. |
| Murphi models | The models leave out global entries, the walk cache, Svnapot and the superpage flags, and the message model has one port per hart (see the ordering note). |
| one waived mutant | Row 24 of `dv/mutants/mutants.csv` changes logic that nothing reads in that state; the reason is in the table. |
| coverage counters | Verilator 5.052 generates no counter for the case arms of `vpn_mask` in `bg_pkg` and `vpn_part` in `bg_ptw`, so seven lines read zero in every run and count as missed. Toggle, expression and FSM coverage are not measured. |
| gate-level scope | `make gates` runs the synthesized netlists. The routed netlists have not been simulated. |
