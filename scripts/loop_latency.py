#!/usr/bin/env python3
"""FI credit loop latencies from the latency probe's log"""

import argparse
import re
import statistics
import sys
from collections import defaultdict

LINE = re.compile(r"LAT fi=(\d+) t=(\d+) ev=(\w+)(.*)$")
FIELD = re.compile(r"(\w+)=(\w+)")
REQUEST = 8
GRANT = 10
CNT_MASK = (1 << 14) - 1


def parse(path):
    events = []
    with open(path, errors="replace") as log:
        for line in log:
            match = LINE.search(line)
            if not match:
                continue
            fields = {key: value for key, value in FIELD.findall(match.group(4))}
            events.append((int(match.group(2)), int(match.group(1)), match.group(3), fields))
    return events


def payload(fields):
    return int(fields["payload"], 16)


def flow_of(fields):
    return int(fields["src"]), int(fields["dst"]), int(fields["class"])


def request_to_grant(events):
    """Destination FI: REQUEST on the wire in, to its GRANT on the wire out"""
    requests = defaultdict(list)
    last_total = {}
    stages = defaultdict(list)
    hub = defaultdict(list)
    sched_out = defaultdict(list)
    to_link = defaultdict(list)
    for cycle, fi, kind, fields in events:
        if "type" not in fields:
            continue
        entry_type = int(fields["type"])
        if kind == "wire_in" and entry_type == REQUEST and int(fields["dst"]) == fi:
            total = payload(fields)
            requests[flow_of(fields)].append((cycle, total & CNT_MASK, (total >> 14) & CNT_MASK))
        elif kind == "hub_credit" and entry_type == REQUEST:
            hub[flow_of(fields)].append(cycle)
        elif kind == "credit_out" and entry_type == GRANT:
            sched_out[(int(fields["dst"]), int(fields["src"]), int(fields["class"]))].append(
                (cycle, payload(fields) & CNT_MASK))
        elif kind == "hub_tx" and entry_type == GRANT:
            to_link[(int(fields["dst"]), int(fields["src"]), int(fields["class"]))].append(
                (cycle, payload(fields) & CNT_MASK))
        elif kind == "wire_out" and entry_type == GRANT:
            # A GRANT names the source as its destination
            key = (int(fields["dst"]), int(fields["src"]), int(fields["class"]))
            total = payload(fields) & CNT_MASK
            if last_total.get(key) == total:
                continue
            last_total[key] = total
            matches = [r for r in requests[key] if r[0] < cycle and total in (r[1], r[2])]
            if not matches:
                continue
            start = matches[-1][0]
            stages["wire in to wire out"].append(cycle - start)
            hub_cycles = [c for c in hub[key] if c >= start]
            if hub_cycles:
                stages["wire in to credit scheduler"].append(hub_cycles[0] - start)
            outs = [c for c, t in sched_out[key] if c >= start and t == total]
            if outs:
                stages["wire in to GRANT out of the scheduler"].append(outs[0] - start)
            links = [c for c, t in to_link[key] if c >= start and t == total]
            if links:
                stages["wire in to GRANT into the link"].append(links[0] - start)
    return stages


def grant_to_sched(events):
    """Source FI: GRANT on the wire in, to the VOQ scheduler's port"""
    arrivals = defaultdict(list)
    stages = defaultdict(list)
    for cycle, fi, kind, fields in events:
        if "type" not in fields or int(fields["type"]) != GRANT or int(fields["dst"]) != fi:
            continue
        key = (fi, int(fields["src"]), int(fields["class"]), payload(fields) & CNT_MASK)
        if kind == "wire_in":
            arrivals[key].append(cycle)
        elif kind == "link_rx":
            if arrivals[key]:
                stages["wire in to link out"].append(cycle - arrivals[key][-1])
        elif kind == "hub_sched":
            if arrivals[key]:
                stages["wire in to VOQ scheduler"].append(cycle - arrivals[key].pop())
    return stages


def request_out(events):
    """Source FI: REQUEST out of the VOQ scheduler, to the wire"""
    given = defaultdict(list)
    stages = defaultdict(list)
    for cycle, fi, kind, fields in events:
        if "type" not in fields or int(fields["type"]) != REQUEST or int(fields["src"]) != fi:
            continue
        key = (fi, int(fields["dst"]), int(fields["class"]), payload(fields))
        if kind == "sched_out":
            given[key].append(cycle)
        elif kind == "wire_out" and given[key]:
            stages["VOQ scheduler to wire out"].append(cycle - given[key].pop(0))
    return stages


def cell_to_pool(events):
    """Destination FI: beat 0 of a unicast cell on the wire in, to its credit in the pool room"""
    arrivals = defaultdict(list)
    ends = defaultdict(list)
    stages = defaultdict(list)
    for cycle, fi, kind, fields in events:
        if kind == "cell_in":
            arrivals[(fi, int(fields["src"]), int(fields["class"]))].append(cycle)
        elif kind == "credit_end":
            key = (fi, int(fields["src"]), int(fields["class"]))
            if arrivals[key]:
                start = arrivals[key].pop(0)
                ends[key].append(start)
                stages["beat 0 in to credit end"].append(cycle - start)
        elif kind == "pool":
            key = (fi, int(fields["src"]), int(fields["class"]))
            if ends[key]:
                stages["beat 0 in to pool room"].append(cycle - ends[key].pop(0))
    return stages


def report(title, stages):
    print(title)
    for name, values in stages.items():
        if values:
            print(f"  {name}: {len(values)} samples, min {min(values)}, median "
                  f"{statistics.median(values):g}, max {max(values)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="+", help="run logs of the latency tests")
    args = parser.parse_args()
    for path in args.logs:
        events = parse(path)
        if not events:
            print(f"{path}: no probe lines, was +latency_probe given?", file=sys.stderr)
            return 1
        print(f"{path}: {len(events)} events")
        report("REQUEST to GRANT at the destination FI", request_to_grant(events))
        report("REQUEST from the VOQ scheduler to the wire at the source FI", request_out(events))
        report("GRANT to the VOQ scheduler at the source FI", grant_to_sched(events))
        report("Cell to the pool at the destination FI", cell_to_pool(events))
    return 0


if __name__ == "__main__":
    sys.exit(main())
