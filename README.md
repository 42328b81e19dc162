# Antsirabe-PPS

Antsirabe-PPS is a two-chip parallel packet switch fabric in hand-written
SystemVerilog. The fabric interface (FI, top `ats_fi_top`) takes four 512-bit
AXI4-Stream host ports, packs packets into 256-byte cells and sprays them over
the switching planes. The plane element (PE, top `ats_pe_top`) forms one plane,
an output-queued switch with one link to every FI. Both chips are built from
this source tree and run one clock at 450 MHz in ASAP7.

```
 host ports (4 x AXIS)                                     host ports (4 x AXIS)
        |                                                            ^
  +-----v------------------------ FI -----------------------------+  |
  | packer -> VOQ buffer -> VOQ scheduler -> spray -> plane links |  |
  |                                                  |      ^     |  |
  |   credit scheduler <-- entry hub <---------------+      |     |  |
  |                        resequencer -> egress -----------+-----+--+
  +-------------------------------------------|------^-------------+
                                              v      |
               +--------------- PE (one per plane) --------------+
               | links -> header check, route -> shared buffer   |
               |   -> output scheduler -> links; entry switch    |
               +-------------------------------------------------+
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Design, with `rtl/fi.f` and `rtl/pe.f` for the two shipped builds |
| `dv/` | Checkers, unit testbenches, the fabric testbench, mutant table, test inputs |
| `doc/` | Specification (`interface.rst` and its chapters), architecture, design notes, review, test plan |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi model of the credit protocol |
| `syn/` | Constraints and layout settings |
| `sw/` | C register header |
| `tools/` | Everything that names the house tools; see `tools/README.rst` |

## Checks

The test command is `make ci`. It runs `make lint` (Verilator `-Wall` and
slang on each shipped build, waivers with reasons in `rtl/lint/`),
`make test` (every test listed in a `dv/**/tests.txt` in Verilator, with
assertions on, and the reset, loss and link-fault tests in the four-state
simulator as well, except the known failures that the known issues leave to
`make regress`), `make elab` (the synthesis tool's elaboration check for
latches, loops, undriven and multiply driven nets), `make formal` (the
bounded proofs, each with a time limit) and `make mutants` (every row of
`dv/mutants/mutants.tsv`, deliberate test bugs planted in copies of the
RTL, and the equivalence proofs of the rows that no test can kill). `make regress` runs every test in both simulators and then `make gate`
(each chip's synthesized netlist at its testbench's size, run from unknown
values in the four-state simulator), and `make coverage` (line and branch
coverage per unit), `make model`, `make long`, `make latency` and `make synth` run outside
CI. `make ci CI_COVERAGE=1` takes the
coverage figures from its own test build, which makes the run longer than
the CI limit allows. The steps, their run times and
the tests that run in both simulators are described in
`doc/verification.rst`, and `tools/README.rst` says which tool runs each
step.

## Status

The sections below say what has been built and run. Figures name the target
that measured them.

Built and tested at unit level:

* common library (RAM wrappers with ASAP7 macro tiling, FIFOs, arbiters,
  CRC-32 by beat and by chunk position, frame timer, reset synchronizer)
* end-to-end cell CRC: the packer forms each cell's CRC as the cell fills,
  the spray folds in the fields stamped at dequeue, and no link holds a cell
  store; receivers write beats as they arrive and link a cell only after its
  check
* plane link layer (framing, control beats with four addressed entries,
  link state, link-local entries refreshed by the refresh interval, the
  FI's pause state in every control-slot beat while a class is paused) and
  the FI entry hub
* PE ingress with multicast allowance on demand (cumulative wanted and sent
  counts per link session, grants in turn among the links that want,
  reconciliation after two frames), shared buffer with read lanes whose
  winner rotates on a group conflict and a two-cell prefetch per output,
  write groups chosen ahead at 32 and 64 links, replication of a whole
  segment onto every member output in one cycle, dynamic thresholds per
  output and class applied at replication, output scheduler, control entry
  switch, PE top
* FI packer and a VOQ buffer shared by the four host ports, each queue kept
  as two interleaved sub-lists so that one queue dequeues at one cell per
  cycle with its tables in macros at 32,768 cells, with a per-queue stop
  vector toward the hosts (`fi_host_stop`), VOQ scheduler and credit
  requester, spray allocator and plane queues, resequencer with loss by
  timeout, discard and plane passage, 4,096-cell egress with a unicast total
  limit of 2,048 and a multicast reserve that covers one lost control beat,
  egress credit scheduler in which a flow blocked by a limit holds only the
  grants that draw on that limit, with a pool of 44 cells per UP plane link,
  and multicast segments cut at a failed plane named to every FI so that
  members break them at once
* new session per peer FI (quiet time, handshake, flush of both schedulers
  and the egress, reclaim of a peer unreachable for the quiet time, plane
  links held DOWN for 16,384 cycles after an FI reset), and control refresh
  at the reset interval of 4,096 cycles at 64 FIs
* CSR block for both chips with 64-bit statistics counters, error status and
  interrupt, and the C register header

The PE top is also tested alone at 4, 16 and 64 links (`dv/pe_top`) against a
model of the PE written from the specification. The buffer is tested alone
at 4 to 64 links, and replication at 4 and 64 links.

Fabric tests (`make test`, four FIs and four PEs at four planes, in
Verilator): one packet end to end, random unicast of 64 to 9,216 bytes with
random `tready`, host drops, reset of the fabric in mid-traffic, reset of a
PE alone, allocators synchronized onto one plane, cell drop and corruption,
plane down, plane drop mid-packet and a plane lost while a flow's first
packets are sprayed, sequence wrap, a weight change with credit outstanding,
the host stop honoured by the host, one host port using more than a quarter
of the VOQ buffer, granted cells held behind strict traffic, a destination
with every link down past the loss timeout, control beats corrupted under
full load, multicast with and without a failed plane, a plane that fails
twice under unicast of seven classes and multicast at the cap with every
PE's cells traced and checked against its counters, multicast to groups
of every size, with one FI held in reset, with every egress port stalled
under 39-cell and 54-cell segments, with one slow member and with control
beats corrupted, an FI reset alone, reset twice and powered off, a PE reset
during an FI's restart, a session start-up with a peer that has no traffic
for the FI (its answer lost, and `REFRESH` above the settle time),
corrupted cells from a source without a session, the credit protocol's
seven counterexamples
(`doc/spec/credit.rst`) and the statistics of both chips read over APB.
Random unicast also runs at eight planes. The reset, loss and link-fault
tests named in `doc/verification.rst` also run in the four-state simulator
in CI, and `make regress` runs the rest there. `doc/known_issues.rst` lists
the tests that fail.

Credit protocol (`make model`): nine Murphi runs of the message model and the
credit scheduler pipeline pass; `doc/spec/credit.rst` gives their sizes, state
counts and what they leave out. The message model has the session answers of
an UP FI and shows that a session in SYNC comes UP when its peer sends it
nothing else, but not the bound on the time it takes.

Synthesis at the slow corner (`make synth`, results in
`doc/design/timing.rst`): plain `make synth` builds both chips flat at full
size, and both still miss 450 MHz, so it fails. The FI at 32,768 cells
missed by 688.2 ps before the cell buffer's bank stages and the fixes of the
scheduler, spray, pool, egress, credit scheduler and CSR paths, and by
179.9 ps after them (the spray's multicast counts, the packer into the
free pool, the CSR statistics, the VOQ scheduler and the resequencer), with
the layout estimate met. The PE at 64 links missed by 297.5 ps before the
buffer and scheduler fixes and by 302.3 ps after them, on other paths (a
link's cell start into the allocator and the row groups, an output
scheduler and the class statistics). The fixes made for those paths have
not been measured in the flat PE, whose last run ran out of memory. The
unit figures are in the timing closure note.

Layout (`make pnr`, unit by unit at the layout size set, results in
`doc/design/timing.rst`): the FI entry transmitter and receiver, session,
spray, credit scheduler, VOQ scheduler, resequencer, packer and CSR, the
link, and the PE output scheduler, class statistics, entry switch and CSR
are placed and routed whole. The VOQ buffer manager, egress, PE buffer and PE ingress are
laid out by their submodules, with one copy of each submodule that is
repeated per link, output, host port or cell column. Every other entry of the
default list routed with no DRC violation, met setup and hold at both
corners and was proved equal to its RTL in its last layout, most of them on
RTL older than the latest timing fixes, which were not all laid out again
(timing closure note, section Layout). The whole VOQ cell buffer and the egress cell
buffer, 128 SRAM macros each, miss setup and hold and stand last in the
default list, so `make pnr` fails on them. The
logic that the four parents hold outside their submodules, and the whole
chips, are not laid out.

Gate-level runs (`make gate`, outside CI, results in
`doc/verification.rst`): from unknown values, the PE netlist at four links
passes the PE top multicast test, and the fabric's one-packet and random
unicast tests pass with FI 0 on its netlist, each with every control output
known after reset.

Proofs (`make formal`, in CI): the spray's round robin and the plane queue
bound N - ceil(N/K) at N = 4, K = 2 and N = 8, K = 4 are full proofs, and
so are the credit scheduler's compare tree and prefix adder against the
plain compare and sum. The
buffer managers (the VOQ buffer manager at 14 cycles with its sub-lists),
the credit pool, the resequencer (at one FI, 24 cycles deep) and the PE
buffer (22 cycles, unicast cells only) have bounded proofs that pass, and a
planted early splice in a copy of the buffer manager's harness is caught.
Depths and gaps are in `doc/design/formal.rst`.

Credit loop latency (`make latency`, in Verilator, at light load): each FI
passes a REQUEST on to the credit scheduler in 6 cycles and sends its GRANT
20 cycles after the REQUEST arrived, passes a GRANT to the VOQ scheduler in 6
cycles and shows a unicast cell's credit in the pool room 21 cycles after its
first beat (medians). The figures are in the credit scheduler design note.

Targets (`make long`, seed 1, in Verilator): fairness is missed. Over
20,000 cells counted from the end of the 5,000-cycle warm-up,
`fabric_fairness_near_share`, in which FI 0's own source offers its full
rate and the other three offer 600 per thousand, gave 0.1324, 0.1323,
0.2609 and 0.4744 for the weights 1, 1, 2 and 4, because the egress passes
a start-up backlog granted in proportion to the offered load. With every
source at full rate (`fabric_fairness_full_rate`) the shares were 0.1266,
0.1255, 0.2494 and 0.4985, and at 868 per thousand (`fabric_fairness`)
0.1247, 0.1265, 0.2513 and 0.4975, both within the target. Throughput is missed at
0.9478 (`fabric_throughput`, on the present RTL), and `make long` also fails
that run if it falls below this figure. Isolation is missed in both cases
(`fabric_isolation` and `fabric_isolation_mixed`). Their figures and causes
are in `doc/known_issues.rst`. The fairness and isolation runs were made on
earlier RTL and have not been run again since the credit loop changes of
both chips.

## Known issues

Every known issue is listed with its reason in `doc/known_issues.rst`. The
VOQ buffer manager and both whole chips miss the clock,
the PE multicast test at 64 links broke its refusal bound when last run,
a PE output that leaves UP
can send part of a multicast copy, or a paused copy, that was queued before
the outage once it is back, the egress cell buffer and the whole VOQ cell
buffer do not pass `make pnr`, the statistics test's model counts no header drop for a multicast segment whose first cell a fault removes, the fairness, throughput and isolation targets are not met, coverage has not been
measured over the whole suite, and `make ci`, which took 27 minutes on
eight cores in the latest clean-clone `.ci/run`, has not been run on two
cores (about 95 minutes computed from its processor time).
