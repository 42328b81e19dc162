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

The test command is `make ci`, which runs `make lint` (Verilator `-Wall` and
slang on each shipped build, waivers with reasons in `rtl/lint/`),
`make test` (every testbench listed in a `dv/**/tests.txt`, in Verilator and
in the simulator, with assertions on) and `make elab` (the synthesis tool's
elaboration check for latches, loops, undriven and multiply driven nets).
`make formal`, `make model`, `make mutants` and `make synth` run outside CI.
`tools/README.rst` says which tool runs each step.

## Status

The sections below say what has been built and run. Figures name the target
that measured them.

Built and tested at unit level:

* common library (RAM wrappers with ASAP7 macro tiling, FIFOs, arbiters,
  CRC-32, frame timer, reset synchronizer)
* plane link layer (framing, CRC, control beats, link state) and the FI entry
  hub
* PE ingress, shared buffer, output scheduler, control entry switch, PE top
* FI packer and VOQ buffer manager, VOQ scheduler and credit requester, spray
  allocator and plane queues, resequencer and egress, egress credit scheduler
* CSR block for both chips and the C register header

Fabric tests (`make test`, Verilator, four FIs and four PEs at four planes)
that pass: one packet end to end, random unicast of 64 to 9,216 bytes with
random `tready`, host drops, reset of the fabric in mid-traffic, reset of a PE
alone, allocators synchronized onto one plane, cell drop and corruption, plane
down and plane drop mid-packet, sequence wrap and a weight change with credit
outstanding. The same tests in the four-state simulator are known issues.

Credit protocol (`make model`): eight Murphi runs of the message model and the
credit scheduler pipeline pass; `doc/spec/credit.rst` gives their sizes, state
counts and what they leave out.

Synthesis at the slow corner (`make synth`, results in
`doc/design/timing.rst`): the PE top at 16 links, the plane link, the credit
scheduler and the CSR meet 450 MHz. Five FI units do not yet.

Proofs (`make formal`): the spray's round robin and the plane queue bound
N - ceil(N/K) at N = 4, K = 2 and N = 8, K = 4 are full proofs. The buffer
managers and the credit pool have bounded proofs, whose depths are in
`doc/design/formal.rst`.

## Known issues

Every known issue is listed with its reason in `doc/known_issues.rst`.
Multicast, the session restart in RTL, loss declaration from discard entries,
timing closure of five FI units and the layout run are not finished, and the
throughput, fairness and isolation targets have not been measured.
