# Bazaruto-MSHR

Bazaruto-MSHR is the miss-handling side of one GPU L2 slice, written in
SystemVerilog for ASAP7 at 400 MHz. The slice holds 512 KiB in 16 ways of
128-byte lines with four 32-byte sectors. It takes one 64-byte request per cycle,
returns one 64-byte response per cycle, tracks misses in 128 scope-tagged MSHR
entries that share 512 merge targets, and reaches memory through a 256-bit AXI4
master. Software sets region policies, the merge mode and reads counters through
APB.

```
                 request port                         response port
                      |                                     ^
                      v                                     |
  APB --> bzm_csr --> bzm_req ---------------------------> bzm_data
          regions    S0 front end, T1/T2 tag pipeline     4 banks x 16 ways of
          counters   tag array, PLRU, T2 decision         256x256 SRAM macros,
                      |        |         |         |      fill buffer, responses
                      |        |         |         |         ^    |      ^
                      v        v         v         v         |    |      |
                  bzm_fair  bzm_mshr  bzm_scope  bzm_wb <----+----+      |
                  replay    128 entr. fences,    16-entry    victim and  |
                  queue,    512 tgts  colours,   write buf.  write data  |
                  admission CAM, walk epoch      fail table              |
                               |   ^                |                    |
                               v   | fill beats     v                    |
                              bzm_axi: AR/R, AW/W/B, 256-bit AXI4 -------+
```

## Features

- Two-stage tag pipeline at one request per cycle with forwarding, so requests to
  one set or line never stall for a hazard; way-sliced tag array with per-sector
  valid, dirty and poison bits and per-line freshness scope and epoch.
- Region table of eight regions with write-back, write-through, streaming and
  uncached policies, changed at run time under traffic; full-sector
  write-validate and partial-write fetch and merge.
- Set visits in the tag pipeline: an epoch scrubber that demotes stale lines once
  per 128 device or system acquires, and a clean walk that writes back the dirty
  lines of a region leaving write-back and reports completion in CTRL.CLEAN_BUSY.
- 128 MSHR entries with a two-stage address CAM, scope tag, issue epoch and
  merge-closed bit; 512 targets in linked lists; one target answered per cycle.
- Scoped reads (a valid sector serves a read at S when it is dirty, S is DIE, or
  the line is fresh at S in the current acquire epoch), merging into open entries
  of the read's scope or wider, and superseding: a new allocating entry takes
  over the array writes of the older pending entries of its line, which answer
  from the fill buffer.
- Fence engine with 16 slots: acquires wait on per-fence counters fed by the
  entries' wait masks (scoped, conservative or no-merge mode), releases wait on
  per-requester write counters.
- Replay queue of 32 with level wake-up conditions, group and line order, and MSHR
  admission over 16 groups with per-period fairness credits (FAIR_PERIOD).
- Data array on 64 fakeram7_256x256 macros in four banks, read-modify-write for
  partial writes, write-target merge into fills, one fill buffer line per entry.
- 16-entry eviction and write-through buffer with read-after-evict forwarding and
  a 16-line failed-write table; reads that wait on a failed write complete as
  failed fills. AXI4 master with 128 read ids and 16 writes outstanding, scope on
  AxUSER, SLVERR/DECERR poisoning and BRESP error capture.
- Counters for merges, acquire stall cycles, downstream read and write bytes,
  allocations per group and errors.

The interface is specified in `doc/interface.rst` and the units in
`doc/microarchitecture.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| use case 1: downstream read bandwidth, streaming sector reads, 128-cycle round trip, 200,000 cycles | at least 0.90 | 0.950 | `make uc1` |
| use case 2: device acquire with only die-scope fills pending | at most 8 cycles | 4 cycles (conservative mode: 334) | `make test` (uc2_acquire_latency) |
| use case 3: downstream reads per line and scope, 64 requesters on 8 lines | at most 1 | 1 | `make test` (uc3_hot_merge) |
| use case 4: deviation from the fair share of allocations in every 4,096-cycle window | at most 10% (rounded up to a whole allocation) | 4.1% worst over seeds 1 to 5, 8 of 8 windows judged on each (see known issues) | `make uc4` (uc4_fairness) |
| use case 5: requests accepted per cycle on all-hit traffic with 25% partial writes | at least 0.95 | 0.981 | `make uc5` |
| use case 6: region and merge-mode writes under traffic (every pair of policies and of modes) | scoreboard clean | clean | `make test` (uc6_mode_changes, uc6_wb_exit_remote) |
| line and branch coverage of `rtl/` | at least 90% | 99.1% of lines, 99.4% of branches | `make coverage` |
| formal proofs at reduced size | every proof passes | 4 of 4 (2 unbounded, 2 bounded at depth 10 and 18) | `make formal` |
| mutants killed | 30, at most 2 waived | 27 of 29, 2 waived; one row left the table when its line was replaced (see `doc/verification.rst`) | `make mutants` |
| worst setup slack at 2.5 ns, slow corner | at least 0 | -214.4 ps in the netlist view (read issue into the AR registers), 49 failing endpoints in three units; the synthesis estimate of the layout meets the clock with 13 ps to spare (see known issues) | `make synth` |

`make uc1` also reads the bandwidth of use case 1 from the CNT_RD_BYTES counter
over the same cycles and fails if it differs from the testbench's count of R
beats (0.950 both ways on seed 1). `make uc5` does the same for the downstream
bytes of its window, which are zero on all-hit traffic.

## Building and testing

```
make test
```

runs the unit testbenches (RAM wrappers, registers, MSHR file, fence engine,
replacement) and the top-level regression under Verilator and the simulator.
`make lint` runs Verilator with `-Wall` and slang, `make elab` checks the design
for latches, combinational loops and undriven or multiply driven nets,
`make formal` runs the proofs, `make coverage` and `make mutants` measure the
testbench, and `make model` runs the protocol models (outside CI). The tools and
the steps they run are listed in `tools/README.rst`.

Repository layout: `rtl/` (RTL and file lists, `rtl/macros/` simulation models of
the macros), `include/` (register header), `dv/` (testbenches, test lists,
formal harnesses, protocol models, mutant table), `doc/` (specification and
notes), `syn/` (constraints), `tools/` (tool commands).

## Known issues

| issue | reason |
|---|---|
| Use case 4 judges only the odd groups' split | Under the hot-spot load only the odd groups are backlogged in any window (seeds 1 to 5 of `make uc4`). Reads of the hot lines are mostly covered by an AXI read of their line in flight, so an even group's share equals its own allocations and the test cannot tell whether the even groups are held below a fair level. |
| The netlist misses 2.5 ns | `make synth` fails in the netlist view in `bzm_axi` (-214.4 ps, 41 endpoints, the read's line through the write buffer checks into the AR registers), `bzm_scope` (-30.8 ps, 7) and `bzm_mshr` (-13.6 ps, 1); its layout estimate meets the clock. Two RTL changes to the read issue path were measured and not kept, because other units failed at more endpoints (see `doc/timing.rst`) |
| A read can wait for an older narrower entry | a read at scope S that finds only a narrower entry of its line whose fill has started waits for the rest of that fill before it allocates its own entry, where the requirements let it allocate at once |
| The mutant table holds 29 rows | M10's line was replaced by a timing change in the target slot list, so the row left the table as its rules allow; a new row is to be drawn |
| Two mutants are waived, not killed | M23 and M24 change reset values that no test tells apart, and no equivalence proof was made (reasons in `dv/mutants/waivers.tsv`) |
| The fence engine's proofs are bounded | at depth 10 and 18 at reduced size; the MSHR queue and the target slot list are proved unbounded |
| The clean walk can be delayed by traffic | a line whose dirty way is replaced between the walk's two visits is looked at again, so traffic that keeps doing so could delay completion without bound; seen in no test |
| Tag writes of T2 and a fill to one way slice in different sets | T2 pauses one cycle instead of queueing and forwarding the later write |
| Writes wait longer than needed on superseded entries | a write to a sector that a superseded entry fetches waits for that fill, and a write-target wait lasts until the entry is freed |
| Place and route is not set up | `make pnr`, the gate-level test and the equivalence check of the routed netlist are owed before a release |
