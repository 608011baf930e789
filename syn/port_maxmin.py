#!/usr/bin/env python3
"""Max-min unit port budgets."""

import argparse
import math
import pathlib
import re
import sys
import time

INF = float("inf")
CLOCK = 0


def read_sdc(path):
    text = path.read_text()
    period = float(re.search(r"set clock_period\s+([0-9.]+)", text).group(1))
    io_fraction = float(re.search(r"set io_fraction\s+([0-9.]+)", text).group(1))
    return period, io_fraction


# Read the unit port bits, bridge ports and top gates that unit_links.tcl lists
def read_links(path):
    units = {}
    bits = []
    bridge = []
    gate_pins = {}
    arcs = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        if kind == "unit":
            units[fields[1]] = fields[2]
        elif kind == "bit":
            bits.append((fields[1], fields[2], fields[3], fields[4]))
        elif kind == "bridge":
            bridge.append((fields[1], fields[2], fields[3]))
        elif kind == "pin":
            gate_pins.setdefault(fields[1], []).append((fields[2], fields[3], fields[4]))
        elif kind == "arc":
            arcs.setdefault((fields[1], fields[2]), []).append((fields[3], float(fields[4])))
    if not units or not bits:
        sys.exit(f"maxmin: {path} lists no unit ports")
    return units, bits, bridge, gate_pins, arcs


def read_records(path, tag):
    records = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == tag:
            records.append(fields[1:])
    return records


class Constraints:
    """Difference constraints b[dst] >= b[src] + const + coef * margin."""

    def __init__(self):
        self.period = 0.0
        self.names = ["clock"]
        self.index = {}
        self.src = []
        self.dst = []
        self.exact = []
        self.const = []
        self.coef = []
        self.label = []

    def node(self, key):
        if key not in self.index:
            self.index[key] = len(self.names)
            self.names.append(key)
        return self.index[key]

    def add(self, src, dst, exact, coef, label):
        self.src.append(src)
        self.dst.append(dst)
        self.exact.append(exact)
        self.const.append(math.ceil(exact - 1e-6))
        self.coef.append(coef)
        self.label.append(label)

    # Order the port nodes so that every edge between ports runs forward.
    # An edge into the clock node closes a path and is kept apart.
    def prepare(self):
        count = len(self.names)
        self.out = [[] for _ in range(count)]
        self.into = [[] for _ in range(count)]
        self.closing_from = [[] for _ in range(count)]
        self.closing = []
        indegree = [0] * count
        for edge, (src, dst) in enumerate(zip(self.src, self.dst)):
            if dst == CLOCK:
                self.closing.append(edge)
                self.closing_from[src].append(edge)
            else:
                self.out[src].append(edge)
                self.into[dst].append(edge)
                indegree[dst] += 1
        order = [node for node in range(count) if indegree[node] == 0]
        position = 0
        while position < len(order):
            for edge in self.out[order[position]]:
                dst = self.dst[edge]
                indegree[dst] -= 1
                if indegree[dst] == 0:
                    order.append(dst)
            position += 1
        if len(order) != count:
            sys.exit("maxmin: the paths through the units form a loop")
        self.order = order

    def weights(self, margin, levels):
        return [c + k * (margin if level is None else level)
                for c, k, level in zip(self.const, self.coef, levels)]

    # Earliest time of every node, by longest path from the clock
    def earliest(self, weight):
        times = [-INF] * len(self.names)
        times[CLOCK] = 0.0
        for node in self.order:
            start = times[node]
            if start == -INF:
                continue
            for edge in self.out[node]:
                value = start + weight[edge]
                if value > times[self.dst[edge]]:
                    times[self.dst[edge]] = value
        return times

    # Longest path from every node back to the clock (the negated latest time)
    def remaining(self, weight):
        times = [-INF] * len(self.names)
        times[CLOCK] = 0.0
        for edge in self.closing:
            times[self.src[edge]] = max(times[self.src[edge]], weight[edge])
        for node in reversed(self.order):
            best = times[node]
            for edge in self.out[node]:
                after = times[self.dst[edge]]
                if after != -INF and weight[edge] + after > best:
                    best = weight[edge] + after
            times[node] = best
        return times

    def feasible(self, weight):
        times = self.earliest(weight)
        return all(times[self.src[edge]] + weight[edge] <= 1e-6 for edge in self.closing)

    # Slack of the worst closed path through every edge
    def edge_slacks(self, weight):
        early = self.earliest(weight)
        late = self.remaining(weight)
        slacks = []
        for edge, (src, dst) in enumerate(zip(self.src, self.dst)):
            after = 0.0 if dst == CLOCK else late[dst]
            if early[src] == -INF or after == -INF:
                slacks.append(INF)
            else:
                slacks.append(-(early[src] + weight[edge] + after))
        return slacks


def unit_bus(port):
    return re.sub(r"\[[0-9]+\]$", "", port)


def tcl_word(text):
    return "{" + text + "}" if re.search(r"[\[\]$ {}\\\"]", text) else text


# Find the largest margin that the unfrozen segments can share, by bisection
def widest_margin(graph, levels, low, high, step):
    if graph.feasible(graph.weights(high, levels)):
        return high
    while high - low > step:
        middle = low + (high - low) / 2
        if step >= 1:
            middle = math.floor(middle)
        if graph.feasible(graph.weights(middle, levels)):
            low = middle
        else:
            high = middle
    return low


# Name a segment and give its delay, or the bridge port's time for a
# bridge link. A folded name stands for every bit of its buses.
def describe(graph, edge, folded=False):
    label = graph.label[edge]
    src = graph.names[graph.src[edge]]
    dst = graph.names[graph.dst[edge]]
    delay = graph.exact[edge]
    if label == "reg2out":
        text, value = f"{dst[0]} reg->{dst[1]}", delay
    elif label == "reset2out":
        text, value = f"{dst[0]} rst_n->{dst[1]}", delay - graph.io_delay
    elif label == "in2reg":
        text, value = f"{src[0]} {src[1]}->reg", delay + graph.period
    elif label == "feed":
        text, value = f"{src[0]} {src[1]}->{dst[1]}", delay
    elif label == "top":
        text, value = f"top {src[0]}/{src[1]}->{dst[0]}/{dst[1]}", delay
    elif label == "bridge_in":
        text, value = f"bridge input->{dst[0]}/{dst[1]}", delay
    else:
        text, value = f"{src[0]}/{src[1]}->bridge output", -delay
    if folded:
        return re.sub(r"\[[0-9]+\]", "[*]", text)
    return f"{text} {value:.1f}"


# Collect the closed paths that have no slack at a margin, counting the bits
# of one bus as one path
def binding_paths(graph, margin, limit):
    weight = graph.weights(margin + 0.05, [None] * len(graph.src))
    slacks = graph.edge_slacks(weight)
    tight = [slack < 0 for slack in slacks]
    starts = [edge for edge in graph.out[CLOCK] if tight[edge]]
    patterns = {}
    stack = [(edge, [edge]) for edge in starts]
    walked = 0
    while stack and walked < limit:
        edge, path = stack.pop()
        dst = graph.dst[edge]
        if dst == CLOCK:
            walked += 1
            text = " | ".join(describe(graph, step) for step in path)
            folded = " | ".join(describe(graph, step, True) for step in path)
            entry = patterns.setdefault(folded, [0, text])
            entry[0] += 1
            continue
        for after in graph.out[dst] + graph.closing_from[dst]:
            if tight[after]:
                stack.append((after, path + [after]))
    return sorted(patterns.values(), key=lambda entry: -entry[0])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--links", type=pathlib.Path, required=True)
    parser.add_argument("--segments", type=pathlib.Path, required=True)
    parser.add_argument("--feeds", type=pathlib.Path, required=True)
    parser.add_argument("--sdc", type=pathlib.Path, default=pathlib.Path(__file__).with_name("top_timing.sdc"))
    parser.add_argument("--cap", type=float, default=200.0)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--report", type=pathlib.Path)
    args = parser.parse_args()
    began = time.time()

    period, io_fraction = read_sdc(args.sdc)
    io_delay = io_fraction * period
    units, bits, bridge, gate_pins, arcs = read_links(args.links)
    print(f"maxmin: period {period:.0f} ps, bridge ports at {io_delay:.0f} ps,"
          f" {len(units)} units, {len(bits)} port bits")

    # Index the loads of every top-level net
    graph = Constraints()
    graph.period = period
    graph.io_delay = io_delay
    loads = {}
    drivers = []
    for unit, port, direction, net in bits:
        node = graph.node((unit, port))
        if direction == "input":
            loads.setdefault(net, []).append(("unit", node))
        else:
            drivers.append((node, net))
    bridge_inputs = []
    for name, direction, net in bridge:
        if direction == "input":
            bridge_inputs.append((name, net))
        else:
            loads.setdefault(net, []).append(("bridge", name))
    for gate, pins in gate_pins.items():
        outputs = {pin: net for pin, direction, net in pins if direction == "output"}
        for pin, direction, net in pins:
            if direction != "input":
                continue
            for to, delay in arcs.get((gate, pin), []):
                if to in outputs:
                    loads.setdefault(net, []).append(("gate", outputs[to], delay))

    # Find the unit inputs and bridge outputs that a net reaches, each with the
    # worst delay of the top gates in between
    def reached(net):
        found = {}
        stack = [(net, 0.0, (net,))]
        while stack:
            current, delay, seen = stack.pop()
            for load in loads.get(current, []):
                if load[0] == "gate":
                    if load[1] not in seen:
                        stack.append((load[1], delay + load[2], seen + (load[1],)))
                    continue
                key = load[:2]
                found[key] = max(found.get(key, -INF), delay)
        return found

    # Link unit outputs to unit inputs and bridge outputs, and bridge inputs to
    # unit inputs
    top_edges = 0
    for node, net in drivers:
        for (kind, target), delay in reached(net).items():
            if kind == "unit":
                graph.add(node, target, delay, 0, "top")
            else:
                graph.add(node, CLOCK, delay - (period - io_delay), 0, "bridge_out")
            top_edges += 1
    for name, net in bridge_inputs:
        for (kind, target), delay in reached(net).items():
            if kind == "unit":
                graph.add(CLOCK, target, io_delay + delay, 0, "bridge_in")
                top_edges += 1

    # Add the unit segments: input to register, register to output, input to output
    segment_count = {"in2reg": 0, "reg2out": 0, "reset2out": 0, "feed": 0}
    for unit in units:
        segment_file = args.segments / f"{unit}.seg"
        feed_file = args.feeds / f"{unit}.feed"
        if not segment_file.exists() or not feed_file.exists():
            sys.exit(f"maxmin: {segment_file} or {feed_file} is missing")
        for port, delay in read_records(segment_file, "in2reg"):
            node = graph.node((unit, port))
            graph.add(node, CLOCK, float(delay) - period, 1, "in2reg")
            segment_count["in2reg"] += 1
        for port, delay in read_records(segment_file, "reg2out"):
            node = graph.node((unit, port))
            graph.add(CLOCK, node, float(delay), 1, "reg2out")
            segment_count["reg2out"] += 1
        # Reset arrives as a bridge input does
        for port, delay in read_records(segment_file, "reset2out"):
            node = graph.node((unit, port))
            graph.add(CLOCK, node, io_delay + float(delay), 1, "reset2out")
            segment_count["reset2out"] += 1
        for source, target, delay in read_records(feed_file, "feed"):
            graph.add(graph.node((unit, source)), graph.node((unit, target)), float(delay), 2, "feed")
            segment_count["feed"] += 1
    graph.prepare()
    edge_count = len(graph.src)
    print(f"maxmin: {segment_count['in2reg']} input, {segment_count['reg2out']} output,"
          f" {segment_count['reset2out']} reset and {segment_count['feed']} feedthrough segments,"
          f" {top_edges} top-level links")

    # Find the widest common margin with the exact delays. The table is built
    # from delays rounded up to whole ps, so that whole-ps margins give
    # whole-ps boundary times and the midpoints, rounded down, stay feasible.
    rounded = graph.const
    graph.const = graph.exact
    best = widest_margin(graph, [None] * edge_count, -period, period, 0.01)
    patterns = binding_paths(graph, best, 20000)
    graph.const = rounded
    print(f"maxmin: widest margin {best:.2f} ps per port, {sum(p[0] for p in patterns)} paths bind it")
    for count, text in patterns[:10]:
        print(f"maxmin: binds x{count}: {text}")

    # Raise the margin of every segment in turn. The segments on the paths
    # that stop the common margin are frozen there and the rest go on rising,
    # one ps at a time, up to the cap.
    levels = [None if graph.coef[edge] else 0.0 for edge in range(edge_count)]
    margin = -period
    if not graph.feasible(graph.weights(margin, levels)):
        sys.exit("maxmin: no margin makes the budgets feasible")
    rounds = []
    while any(level is None for level in levels):
        margin = widest_margin(graph, levels, margin, args.cap, 1)
        if margin >= args.cap:
            levels = [args.cap if level is None else level for level in levels]
            break
        slacks = graph.edge_slacks(graph.weights(margin + 1, levels))
        frozen = []
        for edge in range(edge_count):
            if levels[edge] is None and slacks[edge] < 0:
                levels[edge] = float(margin)
                frozen.append(edge)
        rounds.append((margin, frozen))
    print(f"maxmin: {len(rounds)} filling rounds, first at {rounds[0][0] if rounds else margin:.0f} ps,"
          f" cap {args.cap:.0f} ps")

    # Place every timed port in the middle of its window. Ports with an open
    # side take half the period, moved as far as their own segments need.
    weight = graph.weights(0.0, levels)
    early = graph.earliest(weight)
    late = [-value for value in graph.remaining(weight)]
    count = len(graph.names)
    boundary = [None] * count
    boundary[CLOCK] = 0.0
    half = period / 2
    windowed = 0
    for node in range(1, count):
        if early[node] > -INF and late[node] < INF:
            boundary[node] = math.floor((early[node] + late[node]) / 2)
            windowed += 1
    for node in reversed(graph.order):
        if boundary[node] is None and late[node] < INF:
            limits = [half] + [boundary[graph.dst[edge]] - weight[edge] for edge in graph.out[node]
                               if boundary[graph.dst[edge]] is not None]
            limits += [-weight[edge] for edge in graph.closing_from[node]]
            boundary[node] = math.floor(min(limits))
    for node in graph.order:
        if boundary[node] is None:
            limits = [half] + [boundary[graph.src[edge]] + weight[edge] for edge in graph.into[node]
                               if boundary[graph.src[edge]] is not None]
            boundary[node] = math.ceil(max(limits))
    moved = sum(1 for node in range(1, count) if boundary[node] != half
                and not (early[node] > -INF and late[node] < INF))

    # Check every constraint on the whole-ps table and measure each margin
    # with the exact delays
    worst = {}
    for edge in range(edge_count):
        src, dst = graph.src[edge], graph.dst[edge]
        gap = boundary[dst] - boundary[src] - weight[edge]
        if gap < -1e-6:
            sys.exit(f"maxmin: table breaks {describe(graph, edge)} by {-gap:.1f} ps")
        if graph.coef[edge]:
            value = boundary[dst] - boundary[src] - graph.exact[edge]
            unit = graph.names[dst if graph.label[edge] in ("reg2out", "reset2out") else src][0]
            key = (unit, graph.label[edge])
            worst[key] = min(worst.get(key, INF), value)
    print(f"maxmin: {windowed} ports placed in their windows, {count - 1 - windowed} on no closed path,"
          f" {moved} of them off half the period")

    # Fold the bits of a bus that share one time
    lines = []
    for unit, module in units.items():
        buses = {}
        for bit_unit, port, direction, net in bits:
            if bit_unit == unit:
                buses.setdefault(unit_bus(port), []).append(port)
        for bus, ports in buses.items():
            values = {boundary[graph.index[(unit, port)]] for port in ports}
            if len(values) == 1 and (len(ports) > 1 or ports[0] == bus):
                lines.append((f"{module}:{bus}", values.pop()))
            else:
                for port in ports:
                    lines.append((f"{module}:{port}", boundary[graph.index[(unit, port)]]))

    # Write the table
    with args.out.open("w") as table:
        table.write("# Unit port budgets by max-min margin\n\n")
        table.write("# Generated by syn/port_maxmin.py (make budgets) from the unit segments timed\n")
        table.write("# alone and the top-level links of the layout size. Each entry gives a port or\n")
        table.write("# bus of a unit and its boundary time in ps after the clock, which is half the\n")
        table.write("# period where no timed path of the bridge uses the port. Edit the generator,\n")
        table.write("# not this file.\n")
        table.write("array set port_boundary {\n")
        for key, value in lines:
            table.write(f"  {tcl_word(key)} {value:.0f}\n")
        table.write("}\n")
    print(f"maxmin: wrote {len(lines)} entries to {args.out}")

    # Summarize the worst slack of each unit by path class
    for unit in units:
        row = [unit]
        for label in ("feed", "in2reg", "reg2out", "reset2out"):
            value = worst.get((unit, label))
            row.append("none" if value is None else f"{value:.1f}")
        print(f"maxmin: {row[0]:16} feed {row[1]:>7} in2reg {row[2]:>7} reg2out {row[3]:>7}"
              f" reset2out {row[4]:>7}")
    print(f"maxmin: done in {time.time() - began:.0f} s")

    # Write the binding paths and the filling rounds
    if args.report:
        with args.report.open("w") as report:
            report.write(f"widest margin {best:.2f}\n")
            for count, text in patterns:
                report.write(f"binds {count} {text}\n")
            for margin, frozen in rounds:
                folded = {}
                for edge in frozen:
                    name = describe(graph, edge, True)
                    folded[name] = folded.get(name, 0) + 1
                for name, count in sorted(folded.items()):
                    report.write(f"frozen {margin:.0f} x{count} {name}\n")


if __name__ == "__main__":
    main()
