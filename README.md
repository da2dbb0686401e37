# Bazaruto-MSHR

Bazaruto-MSHR is the miss-handling side of one GPU L2 slice, written in
SystemVerilog for ASAP7 at 400 MHz. The slice holds 512 KiB in 16 ways of
128-byte lines with four 32-byte sectors. It takes one 64-byte request per cycle,
returns one 64-byte response per cycle, tracks misses in 128 scope-tagged MSHR
entries that share 512 merge targets, and reaches memory through a 256-bit AXI4
master. Software sets region policies, the merge mode and reads counters through
APB. The repository also holds the slice's first companion, an atomic and
reduction unit that sits in front of it (see its section below).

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

- Request port with a two-place staging register, so `o_req_ready` comes from a
  flop and one request per cycle is still accepted; acquires leave the stage
  ahead of other requests, and an acquire with an empty wait ahead of acquires
  that wait. Such an acquire enters the pipeline without a replay queue place,
  and three places are kept for acquires that may be sent back, so requests
  waiting in the queue do not hold an acquire with an empty wait out of the
  pipeline. The merge mode of an acquire is taken at its acceptance. Every output of `bzm_top` leaves a register.
- Two-stage tag pipeline at one request per cycle with forwarding, so requests to
  one set or line never stall for a hazard; way-sliced tag array with per-sector
  valid, dirty and poison bits and per-line freshness scope and epoch.
- Region table of eight regions with write-back, write-through, streaming and
  uncached policies, changed at run time under traffic; full-sector
  write-validate and partial-write fetch and merge.
- Sector drop (op 4), a cache maintenance request that removes the named
  sectors from the slice. Dirty sectors are written back first, and the
  answer follows the B of every earlier write of the line, so memory holds the
  line when it arrives.
- Set visits in the tag pipeline: an epoch scrubber that demotes stale lines once
  per 128 device or system acquires, and a clean walk that writes back the dirty
  lines of a region leaving write-back, reports completion in CTRL.CLEAN_BUSY and
  finishes within 32,768 counted cycles of the end of its drain under any
  traffic.
- 128 MSHR entries with a two-stage address CAM, scope tag, issue epoch and
  merge-closed bit; 512 targets in linked lists; one target answered per cycle.
- Scoped reads (a valid sector serves a read at S when it is dirty, S is DIE, or
  the line is fresh at S in the current acquire epoch), merging into open entries
  of the read's scope or wider, and superseding at any point of an older fill: a
  read that finds only a narrower entry allocates its own entry and issues its AR
  at once, takes over the array writes and write targets of the older entries of
  its line, and those answer from their fill buffer lines. A write target handed
  over is answered once the line holds its bytes, with the error of the fill that
  brought them.
- Fence engine with 16 slots: acquires wait on per-fence counters fed by the
  entries' wait masks (scoped, conservative or no-merge mode), releases wait on
  per-requester write counters.
- Replay queue of 35 (32 places for port requests, 3 kept for acquires) with
  level wake-up conditions, group and line order, a service order in which a
  ready request is replayed within 36 replay cycles
  under any traffic, and MSHR admission over 16 groups with per-period fairness
  credits (FAIR_PERIOD).
- Data array on 64 fakeram7_256x256 macros in four banks, read-modify-write for
  partial writes, write-target merge into fills, one fill buffer line per entry.
- 16-entry eviction and write-through buffer with read-after-evict forwarding:
  a read of an evicted line takes the sectors the eviction holds from its data
  and reads the others from memory at once, without waiting for its B. A
  16-line failed-write table; reads that wait on a failed write complete as
  failed fills. AXI4 master with 128 read ids and 16 writes outstanding, scope on
  AxUSER, SLVERR/DECERR poisoning and BRESP error capture.
- Counters for merges, acquire stall cycles, downstream read and write bytes,
  allocations per group and errors.

The interface is specified in the Bazaruto-MSHR interface specification and the
units in Microarchitecture and unit interfaces, both in `doc/`.

## Measured results

Release 1.0. The figures below come from the make targets named, run on this
release. Runs start from a random initial state whose seed is printed, so the
figures of the load tests move a little from run to run (Verification,
"Initial state").

| figure | target | measured | make target |
|---|---|---|---|
| use case 1: downstream read bandwidth, streaming sector reads, 128-cycle round trip, 200,000 cycles | at least 0.90 | 0.941 | `make uc1` |
| use case 2: device acquire with only die-scope fills pending, from request to response handshake | at most 8 cycles | 5 cycles (conservative mode: 334) | `make test` (uc2_acquire_latency) |
| use case 3: downstream reads per line and scope, 64 requesters on 8 lines | at most 1 | 1 | `make test` (uc3_hot_merge) |
| use case 4, hot-spot load of the requirements: deviation from the fair share of allocations in every 4,096-cycle window | at most 10% (rounded up to a whole allocation) | 3.5% worst over seeds 1 to 5, the odd groups backlogged | `make uc4` (uc4_fairness) |
| use case 4, second load with all 16 groups backlogged in every window | at most 10% | 11.7% to 12.9% worst per seed, 2 to 4 of 128 group windows outside (missed, see known issues) | `make uc4` (uc4_fairness_all_groups) |
| use case 5: requests accepted per cycle on all-hit traffic with 25% partial writes | at least 0.95 | 0.980 | `make uc5` |
| use case 6: region and merge-mode writes under traffic (every pair of policies and of modes) | scoreboard clean | clean | `make test` (uc6_mode_changes, uc6_wb_exit_remote) |
| line and branch coverage of `rtl/` | at least 90% | 99.4% of lines, 99.3% of branches | `make coverage` |
| cover points of the test plan | every point reached | 131 of 131 reached | `make coverage` |
| protocol models (scope messages with two and three requesters, the T1/T2 pipeline) | every run passes | 5 of 5 pass, the longest in 297 s on a shared machine | `make model` |
| formal proofs at reduced size | every proof passes | 8 proofs pass, all unbounded | `make formal` |
| mutants killed | 30, at most 2 waived | 28 of 30 killed, 2 waived | `make mutants` |
| worst setup slack at 2.5 ns, slow corner, full size | at least 0 | met: +112.2 ps in the netlist view (inside the replay queue, into its offer register); the layout estimate, derated by 8%, meets the clock with 4 ps to spare (354,530 cells) | `make synth` |
| layout at reduced size, 2.5 ns, slow and fast corners, inputs held at least 230 ps after the clock edge | no DRC violation, every net routed, no negative slack | met: 0 violations, 0 of 215,051 nets unrouted; worst slack from extracted parasitics +115.2 ps setup and +40.9 ps hold at the slow corner, +624.2 ps and +15.6 ps at the fast corner (206,223 cells and 62 macros on a 500 um die) | `make pnr` |
| routed netlist equal to its RTL | proved | proved | `make pnr` |
| synthesized full slice: one top-level test, and a run from X with control outputs known after reset and AXI traffic | pass | pass (netlist of 354,530 cells; ready first high in cycle 257, an acquire answered 5 cycles after acceptance; from X, 5 read and 1 write bursts, every response checked) | `make gates` |

`make uc1` also reads the bandwidth of use case 1 from the CNT_RD_BYTES counter
over the same cycles and fails if it differs from the testbench's count of R
beats. `make uc5` does the same for the downstream bytes of its window, which are
zero on all-hit traffic. The layout is made at reduced sizes of the whole top
level, from the same package through its size reduction; the Layout notes give
the sizes and why they stand for the full slice.

## Atomic and reduction unit

`bzm_amo_top` is a companion block that sits in front of the slice, or of any
cache that speaks the slice's request protocol and its sector drop. Upstream it
takes the slice's requests plus ATOMIC, which returns the old values, and
REDUCE, which returns an acknowledgement. Downstream it is a master of the same
protocol, and it has its own AXI4 master for far atomics and its own APB
registers. Its specification is the Atomic and reduction unit interface specification, and
its units are described in the unit's microarchitecture notes, both in
`doc/amo/`.

```
  request port                                            response port
      |                                                         ^
      v                                                         |
  bzm_amo_in ---> bzm_amo_hold ----------------------------> bzm_amo_down ---> slice
  2-place stage   conflict check, hold queue    passed         arbiter into the   request
  decode, region  of 16 in per-line order       requests       slice port, router port
  class, steps        |           |                             of its answers,
      ^               v           v                             own fences, counts
  bzm_amo_csr     bzm_amo_buf    bzm_amo_far --> AXI4 with        ^
  APB regions,    32 x 64 B,     AWATOP, 32 AXI atomics           |
  counters, irq   dirty bytes    outstanding, one ID per chunk    |
                      |  ^                                        |
                      v  |        fetch, write, drop of chunks ---+
                  bzm_amo_alu
                  16 lanes, F32 add
```

- Atomics ADD, MIN, MAX, AND, OR, XOR, INC, DEC, EXCH and CAS on U32, S32, U64
  and S64, and F32 ADD (round to nearest even, subnormals flushed, one canonical
  NaN), on the lanes a byte mask selects in a 64-byte chunk; REDUCE takes every
  operation but EXCH and CAS.
- Placement by region policy and scope: write-back regions and DIE atomics of
  cached regions are performed in a buffer of 32 chunks fetched through the slice;
  uncached regions and wider atomics of write-through and streaming regions are
  sent to memory as AXI atomic transactions, one per lane, after the chunk is
  written back and dropped from the slice.
- RELAXED, ACQUIRE, RELEASE and ACQ_REL semantics at DIE, DEVICE and SYSTEM
  scope, built from releases and acquires the unit sends to the slice, which it
  counts against the slice's limit of three releases per requester.
- Plain requests pass in order with at most two cycles added on the way in and
  one on the way out, unless they meet a chunk in use, in which case they wait
  in the hold queue, or a RELEASE that waits at the head of the request stage.
  A DIE RELEASE waits there only while its requester has a request in the hold
  queue, a far atomic queued or outstanding, or three releases outstanding, and
  a DEVICE or SYSTEM release also for the unit's own writes and its own
  RELEASE. The unit's own writes, fetches and drops take the slice port first,
  a cycle each, and a slice answer right after the answer to an own fetch goes
  upstream a cycle later.
- The unit's own writes copy the dirty bytes when issued, so atomics on a chunk
  never wait for them; a dirty age limit bounds how long bytes stay in the unit.

| figure | target | measured | make target |
|---|---|---|---|
| pass-through, all-hit traffic of the slice's use case 5 | at least 0.95 accepted per cycle, at most 2 cycles added to a request and 1 to a response | 1.000 per cycle, 2 and 1 cycles | `make amo-target-pass` |
| hot reductions: 63 requesters, 32-bit ADD at DIE scope on 8 words of a write-back region, 100,000 cycles | at least 0.95 per cycle, every final value exact | 0.985, exact | `make amo-target-hot-reduce` |
| hot atomics with return on one 32-bit word | at least 0.95 per cycle, old values form one order | 0.998, one order | `make amo-target-hot-atomic` |
| F32 ADD with return on one word / on 16 chunks | at least 0.45 / 0.95 per cycle | 0.500 / 0.970 | `make amo-target-f32` |
| far atomics, DEVICE scope, write-through region, 40 to 400 cycles of memory latency | 32 outstanding sustained, final values exact with a remote agent adding | peak 32, mean 31.27 over the run, exact | `make amo-target-far` |
| local atomic on a buffered chunk | response at most 6 cycles after acceptance | 6 cycles | `make amo-target-latency` |
| unit tests: alone against the slice-port, AXI atomic memory and reference models, and in front of the real slice | every run passes | 112 of 112 alone, 13 of 13 in front of the slice | `make amo-test` |
| line and branch coverage of the unit's RTL (with the RAM wrapper it uses) | at least 90% | 98.9% of lines, 98.9% of branches | `make amo-coverage` |
| worst setup slack at 2.5 ns, slow corner, full size (494,982 cells) | at least 0 | +64.6 ps in the netlist view (F32 second stage), +48 ps by the layout estimate | `make amo-synth` |

Hot reductions use 63 requesters because id 63 is the unit's own. The far target
is judged as a peak of 32 and a mean of at least 0.95 times 32 over the run
(Atomic and reduction unit verification, "Targets"). The unit's synthesis builds for a layout estimate
derated by 8% and is timed at 2.5 ns (Atomic unit synthesis and timing). The unit has no
layout, no mutant table and no list of cover points yet.

## Building and testing

```
make test
```

runs the unit testbenches (RAM wrappers, registers, MSHR file, fence engine,
replay queue, replacement, and the atomic unit's blocks), the slice's top-level
regression and the atomic unit's tests under Verilator and the simulator.
`make lint` runs Verilator with `-Wall` and slang on both tops, `make elab` checks them
for latches, combinational loops and undriven or multiply driven nets,
`make formal` runs the proofs, and `make coverage`, `make amo-coverage` and
`make mutants` measure the testbenches. Outside CI, `make model` runs the protocol
models, `make amo-targets` measures the atomic unit's targets, `make synth` and
`make amo-synth` synthesize the full slice and the atomic unit, `make gates` runs its netlist in the simulator, and
`make pnr` lays out the slice at reduced sizes and proves the routed netlist equal
to its RTL. The tools and the steps they run are listed in `tools/README.rst`.

Repository layout: `rtl/` (RTL and file lists, `rtl/macros/` simulation models of
the macros), `include/` (register header), `dv/` (testbenches, test lists,
formal harnesses, protocol models, mutant table), `doc/` (specification and
notes), `syn/` (constraints), `pnr/` (layout settings and checks), `tools/`
(tool commands).

## Known issues

| issue | reason |
|---|---|
| Use case 4 misses 10% when every group is backlogged | Under the second load the port accepts as many reads from every group, and the even groups merge 10 to 14% of theirs into pending entries, so they allocate about 134 a window against 151 for the odd groups. An admission that holds at most 33 misses cannot move that gap; two changes of the credit backlog were measured and made it worse (Verification, "Every group backlogged"). |
| The reduced layout is not under 40,000 cells | the full-width data path keeps about 12,000 registers, so the smallest sizes that keep every structure give about 163,000 cells after synthesis (Layout, "Reduced sizes") |
| Two mutants are waived, not killed | M23 and M24 change reset values that no test tells apart; an equivalence check of each unit alone finds differences only under traffic that the slice never gives it during reset (`dv/mutants/waivers.tsv`) |
| Tag writes of T2 and a fill to one way slice in different sets | T2 pauses one cycle instead of queueing and forwarding the later write |
| Writes wait longer than needed on superseded entries | a write to a sector that a superseded entry fetches waits for that fill, and a write-target wait lasts until the entry is freed |
| An acquire can wait at the request port behind a full port stage | the port's ready does not depend on the request. Behind 50 or more held writes (16 write buffer entries, 32 replay queue places and the two places of the port stage) an acquire offered behind them is accepted only once a B frees an entry; behind 49 or fewer it is accepted and answered within 8 cycles (`acquire_replay_full`). Likewise, when three acquires sent back for a fence slot wait in the kept places and two more wait for a place in the port stage, an acquire with an empty wait offered behind them is accepted only once their fill ends (`acquire_wait_port_full`, a listed failure of `make test`); with one acquire waiting there it passes it and is answered within 8 cycles (`acquire_wait_sweep`) |
| Two combinations of pipeline events can answer an acquire in 9 cycles | found by reasoning and not simulated: the end of a T2 hold for an MSHR entry followed by a due scrubber visit, or a tag write pause on top of a clean and a scrubber visit (Design review, row F3) |
| Reads of partly dirty evicted lines are served one at a time | a read that takes sectors from an eviction and needs a downstream read for the others waits while an earlier such read is outstanding, and a read whose line has an older write holding a sector that the newest eviction lacks waits for that older write's B before it is served |
| A full failed-write table lets a read return memory without a failed write's bytes | when a write-back's B fails while the 16-line failed-write table is full (ERR_STATUS.FWT_FULL), the line is not entered, and a read of it that reaches issue after the B is issued as usual and answered OKAY with memory's bytes, so the rule that a write answered OKAY is seen by every later read answered OKAY does not hold for it (`forward_fwt_full` checks this behaviour) |
| Output hold is not constrained | the outputs have a minimum delay of 0, so a neighbour's hold is not checked by the layout; it reports the earliest output change per corner instead, which at the fast corner lies 5.9 ps below the latest clock insertion of the slice's own tree (363.5 against 369.4 ps in the last `make pnr`), so a neighbour clocked by such a tree needs hold padding on the outputs it captures (interface specification, "Port timing") |
| The gate-level runs check function only | both runs are zero-delay with timing checks off, and the run from unknown values drives a short AXI sequence with no error responses or backpressure |
| The atomic unit has no layout, mutant table or list of cover points | these sign-off steps of the slice have not been built for the unit yet; its line and branch coverage is measured (`make amo-coverage`) |
| The atomic unit's scoreboard bounds its search of orders | a run fails past 60,000 states, so its random tests keep at most four requests in flight where different operations meet on one word; the slice-port model has no fills in flight or evictions (Atomic and reduction unit verification) |
| A release through the atomic unit stops the requesters behind it | a release part keeps the head of the unit's request stage until its releases are answered, so a release at DEVICE or SYSTEM scope holds every later request for a round trip to memory; no release throughput is specified (Atomic and reduction unit microarchitecture, "Known limits") |
