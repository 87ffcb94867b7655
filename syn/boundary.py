#!/usr/bin/env python3
"""Check the timing of unit-to-unit connections from the port reports."""

import argparse
import hashlib
import os
import re
import sys

PERIOD = 2083.0
IO_DELAY = 0.30 * PERIOD
WIRE = 150.0
SKEW = 50.0
HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(HERE)
STAGES = {"routed": "6_ports.rpt", "synth": "1_ports.rpt"}
# Chip inputs of tgr_top and of tgr_quad, which start a chain at the port budget
CHIPS = ("top", "quad")


class ReportError(Exception):
    pass


def split_bit(name):
    """Return the port and the bit of a report name, with None for a one-bit port."""
    match = re.fullmatch(r"(.*)\[(\d+)\]", name)
    if match:
        return match.group(1), int(match.group(2))
    return name, None


def bit_name(port, bit):
    return port if bit is None else f"{port}[{bit}]"


def to_slack(text, where):
    if text == "none":
        return None
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"{where}: slack '{text}' is not a number")


def keep_worst(table, key, slack):
    if slack is None:
        table.setdefault(key, None)
    elif table.get(key) is None or slack < table[key]:
        table[key] = slack


def unit_sources(unit):
    """Return the files that the layout of a unit is built from, in path order."""
    # Take a block with a file list of its own from that list
    # and a unit of tgr_agg from the list of tgr_agg
    own_list = os.path.join(REPO, "rtl", f"{unit}.f")
    agg_list = os.path.join(REPO, "rtl", "tgr_agg.f")
    if unit != "tgr_top" and os.path.exists(own_list):
        file_list = own_list
    elif unit.startswith("tgr_agg_"):
        file_list = agg_list
    else:
        file_list = os.path.join(REPO, "rtl", "tgr_top.f")
    with open(file_list) as handle:
        listed = [line.strip() for line in handle if line.strip().endswith(".sv")]
    modules = {os.path.basename(path)[:-3]: path for path in listed}
    if unit not in modules:
        sys.exit(f"boundary: {unit} is not a module of {os.path.relpath(file_list, REPO)}")
    configs = ["syn/config.mk", "syn/constraint.sdc"]
    if file_list == own_list:
        configs.append(f"syn/config_{unit[len('tgr_'):]}.mk")
    elif file_list == agg_list:
        configs.append("syn/config_agg.mk")

    # Follow the instances down from the unit
    found = {module for module in modules if module.endswith("_pkg")} | {unit}
    pending = [unit]
    while pending:
        with open(os.path.join(REPO, modules[pending.pop()])) as handle:
            text = re.sub(r"//.*", "", re.sub(r"/\*.*?\*/", "", handle.read(), flags=re.S))
        for module in modules:
            if module not in found and re.search(rf"\b{module}\s*(#|\w+\s*[(\[])", text):
                found.add(module)
                pending.append(module)
    return sorted([modules[module] for module in found] + configs)


def fingerprint(unit, since=None):
    """Hash the sources of a unit as sha256sum lists them, then hash the list."""
    listing = ""
    for path in unit_sources(unit):
        full = os.path.join(REPO, path)
        if since and os.path.getmtime(full) > os.path.getmtime(since):
            sys.exit(f"boundary: {path} changed after {since} was written")
        with open(full, "rb") as handle:
            listing += f"{hashlib.sha256(handle.read()).hexdigest()}  {path}\n"
    return hashlib.sha256(listing.encode()).hexdigest()


def is_latency(fields):
    """Tell a line of reference, flop or macro clock latency."""
    if fields[0] != "latency" or len(fields) < 4:
        return False
    if fields[2] == "reference" and len(fields) == 5:
        values = fields[4:]
    elif fields[2] in ("flops", "macros") and len(fields) == 6:
        values = fields[3:]
    else:
        return fields[2:] == ["macros", "none"]
    try:
        [float(value) for value in values]
    except ValueError:
        return False
    return True


def read_report(path):
    """Return the slack of every output bit, input bit and input-to-output bit pair."""
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    outputs, inputs, through = {}, {}, {}
    period = None
    stamp = None
    latency = []
    ended = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            where = f"{path}:{number}"
            fields = line.split()
            if ended:
                raise ReportError(f"{where}: line after the end mark")
            if line.startswith("#") and period is None:
                continue
            if fields == ["end"]:
                ended = True
            elif len(fields) == 3 and fields[0] == "fingerprint" and period is None:
                stamp = (fields[1], fields[2])
            elif len(fields) == 2 and fields[0] == "period":
                period = to_slack(fields[1], where)
            elif fields and is_latency(fields):
                latency.append(" ".join(fields))
            elif len(fields) == 3 and fields[0] in ("out", "in"):
                port, bit = split_bit(fields[1])
                table = outputs if fields[0] == "out" else inputs
                keep_worst(table.setdefault(port, {}), bit, to_slack(fields[2], where))
            elif len(fields) == 4 and fields[0] == "thru":
                source, source_bit = split_bit(fields[1])
                sink, sink_bit = split_bit(fields[2])
                slack = to_slack(fields[3], where)
                if slack is None:
                    raise ReportError(f"{where}: path without a slack")
                keep_worst(through.setdefault((source, sink), {}), (source_bit, sink_bit), slack)
            else:
                raise ReportError(f"{where}: unparsed line '{line.rstrip()}'")
    if not ended:
        raise ReportError(f"{path} has no end mark, the report is incomplete")
    if period is None or abs(period - PERIOD) > 0.05:
        raise ReportError(f"{path}: period {period} differs from {PERIOD}")
    return {"out": outputs, "in": inputs, "thru": through, "stamp": stamp, "latency": latency}


def check_stamp(unit, report, path):
    if report["stamp"] is None:
        raise ReportError(f"{path} has no fingerprint line")
    named, value = report["stamp"]
    if named != unit:
        raise ReportError(f"{path} is the report of {named}, not of {unit}")
    if value != fingerprint(unit):
        raise ReportError(f"{unit} report is stale, its fingerprint differs from the sources "
                          f"(run make pnr PNR_UNITS={unit})")


def read_table(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 5:
                sys.exit(f"boundary: {path}:{number}: expected 5 tab-separated fields")
            driver, through, load, top, closed = fields
            if closed not in ("check", "open"):
                sys.exit(f"boundary: {path}:{number}: unknown closure '{closed}'")
            hops = [] if through == "-" else through.split(",")
            rows.append({"driver": driver, "through": hops, "load": load,
                         "top": float(top), "closed": closed})
    return rows


def split(name):
    unit, _, port = name.partition(".")
    if not port:
        raise ReportError(f"'{name}' is not unit.port")
    return unit, port


def strip_comments(text):
    return re.sub(r"//.*", "", re.sub(r"/\*.*?\*/", "", text, flags=re.S))


def package_values():
    """Return the integer parameters of tgr_pkg that are given as plain numbers."""
    with open(os.path.join(REPO, "rtl", "tgr_pkg.sv")) as handle:
        text = strip_comments(handle.read())
    values = {}
    for name, value in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*(\d+)\s*;", text):
        values.setdefault(name, []).append(int(value))
    return values


def dimensions(text):
    return [re.sub(r"\s", "", part) for part in re.findall(r"\[([^\]]*)\]", text)]


def declarations(text):
    """Return the packed and unpacked ranges of every declared name, ports included."""
    found = {}
    ranges = r"((?:\[[^\]]*\]\s*)*)"
    pattern = (r"^\s*(?:(?:input|output|inout)\s+)?(?:\w+(?:::\w+)?\s*)?" + ranges
               + r"(\w+)\s*" + ranges + r"[,;)]?\s*$")
    for line in text.splitlines():
        match = re.match(pattern, line)
        if match and not re.match(r"\s*(assign|end|begin|module|import)\b", line):
            found[match.group(2)] = (dimensions(match.group(1)), dimensions(match.group(3)))
    return found


class Top:
    """Nets of tgr_top, the ports they join and the element views between them."""

    def __init__(self):
        with open(os.path.join(REPO, "rtl", "tgr_top.sv")) as handle:
            text = strip_comments(handle.read())
        self.values = package_values()
        self.nets = {}
        for module, body in re.findall(r"\b(tgr_\w+)\s+u_\w+\s*\((.*?)\);", text, flags=re.S):
            for port, net in re.findall(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", body):
                self.nets[(module, port)] = net
        self.declared = declarations(text)
        self.units = {}

        # Collect the per-element views of generate loops
        self.views = {}
        self.bound = {}
        loop = (r"for\s*\(\s*genvar\s+(\w+)\s*=\s*0\s*;\s*\1\s*<\s*(\w+)\s*;\s*\1\s*\+\+\s*\)"
                r"\s*begin\b(.*?)\bend\b")
        for index, bound, body in re.findall(loop, text, flags=re.S):
            view = rf"assign\s+(\w+)\s*\[\s*{index}\s*\]\s*=\s*(\w+)\s*\[\s*{index}\s*\]\s*;"
            for left, right in re.findall(view, body):
                self.join(left, right, bound)

    def root(self, net):
        while net in self.views:
            net = self.views[net]
        return net

    def join(self, left, right, bound):
        for net in (left, right):
            if self.bound.setdefault(net, bound) != bound:
                raise ReportError(f"net {net} of tgr_top has views of other lengths")
        left, right = self.root(left), self.root(right)
        if left != right:
            self.views[left] = right

    def value(self, name):
        if re.fullmatch(r"\d+", name):
            return int(name)
        values = self.values.get(name, [])
        if len(values) != 1:
            raise ReportError(f"tgr_pkg gives {len(values)} plain values for {name}")
        return values[0]

    def outer(self, ranges, what):
        """Return the element count of the outer range and whether its element 0 is at the top."""
        packed, unpacked = ranges
        if unpacked:
            if re.fullmatch(r"\w+", unpacked[0]):
                return self.value(unpacked[0]), True
        elif packed:
            match = re.fullmatch(r"(\w+)-1:0", packed[0])
            if match:
                return self.value(match.group(1)), False
        raise ReportError(f"{what} has no outer range of the form [N] or [N-1:0]")

    def port_ranges(self, unit, port):
        if unit not in self.units:
            with open(os.path.join(REPO, "rtl", f"{unit}.sv")) as handle:
                text = strip_comments(handle.read())
            header = re.search(r"\bmodule\s+\w+.*?\)\s*;", text, flags=re.S)
            self.units[unit] = declarations(header.group(0) if header else "")
        if port not in self.units[unit]:
            raise ReportError(f"rtl/{unit}.sv declares no port {port}")
        return self.units[unit][port]

    def layout(self, unit, port, bits, count):
        """Return the element and the offset of every netlist bit of an array port.

        The slang front end flattens an array port into one vector with the
        element of its left bound in the top bits. Element 0 of an unpacked
        [N] array therefore has the highest bits and element 0 of a packed
        [N-1:0] array the lowest."""
        what = f"{unit}.{port}"
        net = self.nets[(unit, port)]
        ranges = self.port_ranges(unit, port)
        if net not in self.declared:
            raise ReportError(f"tgr_top declares no net {net}")
        if ranges[1][:1] != self.declared[net][1][:1] or \
                (not ranges[1] and ranges[0][:1] != self.declared[net][0][:1]):
            raise ReportError(f"{what} and net {net} differ in their outer range")
        elements, from_top = self.outer(ranges, what)
        if elements != count:
            raise ReportError(f"{what} has {elements} elements, its view has {count}")
        width = len(bits) // elements
        if None in bits or sorted(bits) != list(range(width * elements)):
            raise ReportError(f"{what} has {len(bits)} bits in its report, "
                              f"not {elements} whole elements")
        places = {}
        for bit in bits:
            slot, offset = divmod(bit, width)
            places[bit] = (elements - 1 - slot if from_top else slot, offset)
        return places

    def pairing(self, source, sink, source_bits, sink_bits):
        """Return the sink bit and the view element of every source bit, or None.

        None means that the two ports are not joined bit for bit, because a
        chip port, a gate of tgr_top or another net lies between them. Every
        crossing in tgr_quad or tgr_agg gives None, because their nets are
        not read."""
        if source[0] in CHIPS:
            return None
        net = self.nets.get(source)
        other = self.nets.get(sink)
        if not net or not other or not re.fullmatch(r"\w+", net) or not re.fullmatch(r"\w+", other):
            return None

        # Join one net bit for bit
        if net == other:
            if set(source_bits) != set(sink_bits):
                raise ReportError(f"{source[0]}.{source[1]} and {sink[0]}.{sink[1]} "
                                  f"differ in width on net {net}")
            return {bit: (bit, None) for bit in source_bits}
        if self.root(net) != self.root(other):
            return None
        if self.bound[net] != self.bound[other]:
            raise ReportError(f"nets {net} and {other} of tgr_top have views of other lengths")

        # Join two views of one net element by element
        bound = self.bound[net]
        count = self.value(bound)
        out_places = self.layout(source[0], source[1], source_bits, count)
        in_places = self.layout(sink[0], sink[1], sink_bits, count)
        in_bits = {place: bit for bit, place in in_places.items()}
        if set(in_bits) != set(out_places.values()):
            raise ReportError(f"{source[0]}.{source[1]} and {sink[0]}.{sink[1]} "
                              f"differ in element width")
        label = "group" if bound == "NUM_GROUPS" else "element"
        return {bit: (in_bits[place], f"{label} {place[0]}") for bit, place in out_places.items()}


def chip_input(chip, port):
    """Fail unless the chip top declares the driver of a chain as an input."""
    module = "tgr_top" if chip == "top" else "tgr_quad"
    with open(os.path.join(REPO, "rtl", f"{module}.sv")) as handle:
        text = strip_comments(handle.read())
    if not re.search(rf"^\s*input\b[^;\n]*?\b{port}\b\s*(\[[^\]]*\]\s*)*[,)]?\s*$", text, flags=re.M):
        raise ReportError(f"{module} has no input {port}")


def port_table(reports, unit, kind, port, what):
    """Return every bit of a port with its slack."""
    if unit not in reports:
        raise ReportError(f"no usable report for {unit}")
    table = reports[unit][kind]
    if port not in table:
        raise ReportError(f"{unit} report has no {what}")
    return table[port]


def port_bits(reports, unit, kind, port, what):
    """Return every bit of a port with its slack, failing on a port without a timed bit."""
    table = port_table(reports, unit, kind, port, what)
    if all(slack is None for slack in table.values()):
        raise ReportError(f"{unit} report has no timed path for {what}")
    return table


def cross(state, source, sink, source_bits, sink_bits, top):
    """Carry the worst path to every bit of an output over to the bits of the next input.

    Paired ports hand each bit on to its own partner. Other ports are joined
    every bit to every bit, so the worst bit of one side meets the worst of
    the other. One report of tgr_agg_src stands for all four sources, and an
    array port over the sources in another unit of tgr_agg is joined to it
    this way, so every source is checked with the worst element."""
    pairs = top.pairing(source, sink, source_bits, sink_bits)
    if pairs is None:
        worst = max(state.values(), key=lambda item: item[0])
        return {bit: worst for bit in sink_bits}
    carried = {}
    for bit, item in state.items():
        partner, element = pairs[bit]
        if partner in sink_bits:
            total, parts, path, seen = item
            carried[partner] = (total, parts, path, seen or element)
    if not carried:
        raise ReportError(f"no timed bit of {source[0]}.{source[1]} "
                          f"meets a timed bit of {sink[0]}.{sink[1]}")
    return carried


def order(bit):
    return -1 if bit is None else bit


def check_row(row, reports, top):
    """Return the margin of one chain and the figures of its worst path."""
    unit, port = split(row["driver"])
    if unit in CHIPS:
        chip_input(unit, port)
        state = {None: (IO_DELAY, [IO_DELAY], [port], None)}
        source_bits = [None]
    else:
        slacks = port_bits(reports, unit, "out", port, f"output {port}")
        state = {}
        for bit in sorted(slacks, key=order):
            if slacks[bit] is not None:
                start = PERIOD - IO_DELAY - slacks[bit]
                state[bit] = (start, [start], [bit_name(port, bit)], None)
        source_bits = list(slacks)
    source = (unit, port)

    # Follow every path through the units on the way
    for hop in row["through"]:
        unit, ports = split(hop)
        entry, _, exit_port = ports.partition(":")
        if unit not in reports:
            raise ReportError(f"no usable report for {unit}")
        paths = reports[unit]["thru"].get((entry, exit_port))
        if not paths:
            raise ReportError(f"{unit} report has no timed path for path {entry} to {exit_port}")
        entry_bits = port_table(reports, unit, "in", entry, f"input {entry}")
        carried = cross(state, source, (unit, entry), source_bits, list(entry_bits), top)
        state = {}
        steps = sorted(paths.items(), key=lambda item: tuple(map(order, item[0])))
        for (bit, out_bit), slack in steps:
            if bit not in carried:
                continue
            total, parts, path, seen = carried[bit]
            delay = PERIOD - 2 * IO_DELAY - slack
            step = f"{bit_name(entry, bit)}:{bit_name(exit_port, out_bit)}"
            if out_bit not in state or total + delay > state[out_bit][0]:
                state[out_bit] = (total + delay, parts + [delay], path + [step], seen)
        if not state:
            raise ReportError(f"no timed bit reaches {unit}.{entry} on the way to {exit_port}")
        source = (unit, exit_port)
        source_bits = list(port_table(reports, unit, "out", exit_port, f"output {exit_port}"))

    # Add the path into the load
    unit, port = split(row["load"])
    slacks = port_bits(reports, unit, "in", port, f"input {port}")
    timed = [bit for bit in slacks if slacks[bit] is not None]
    carried = cross(state, source, (unit, port), source_bits, list(slacks), top)
    worst = None
    for bit in sorted(carried, key=order):
        if bit not in timed:
            continue
        total, parts, path, seen = carried[bit]
        end = PERIOD - IO_DELAY - slacks[bit]
        if worst is None or total + end > worst[0]:
            worst = (total + end, parts + [end], path + [bit_name(port, bit)], seen)
    if worst is None:
        raise ReportError(f"no timed bit of the chain meets a timed bit of {row['load']}")
    total, parts, path, seen = worst
    wire = WIRE * (len(row["through"]) + 1)
    margin = PERIOD - (total + wire + row["top"] + SKEW)
    return margin, parts, wire, path, seen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ports", default=os.path.join(HERE, "ports"),
                        help="folder holding the routed <unit>.rpt")
    parser.add_argument("--build", default=os.path.join(REPO, "build", "syn"),
                        help="folder holding <unit>/reports, for the synth stage")
    parser.add_argument("--stage", choices=sorted(STAGES), default="routed")
    parser.add_argument("--report", action="append", default=[], metavar="UNIT=PATH",
                        help="port report of one unit, in place of the default one")
    parser.add_argument("--table", default=os.path.join(HERE, "boundary.tsv"))
    parser.add_argument("--fingerprint", metavar="UNIT",
                        help="print the fingerprint of the sources of a unit and stop")
    parser.add_argument("--since", metavar="PATH",
                        help="with --fingerprint, fail if a source changed after PATH")
    args = parser.parse_args()

    if args.fingerprint:
        print(fingerprint(args.fingerprint, args.since))
        return 0

    rows = read_table(args.table)
    if not rows:
        sys.exit(f"boundary: {args.table} has no chain")
    paths = {}
    for row in rows:
        for name in [row["driver"], row["load"]] + row["through"]:
            unit = name.split(".")[0]
            if unit in CHIPS:
                continue
            if args.stage == "routed":
                paths[unit] = os.path.join(args.ports, f"{unit}.rpt")
            else:
                paths[unit] = os.path.join(args.build, unit, "reports", STAGES[args.stage])
    for item in args.report:
        unit, _, path = item.partition("=")
        if unit not in paths or not path:
            sys.exit(f"boundary: --report {item} names no unit of the table")
        paths[unit] = path

    # Read the reports
    if args.stage == "synth":
        print("boundary: fingerprints are not checked at the synth stage, "
              "so the reports may be older than the sources")
    reports = {}
    unreadable = 0
    for unit in sorted(paths):
        try:
            report = read_report(paths[unit])
            if args.stage == "routed":
                check_stamp(unit, report, paths[unit])
            reports[unit] = report
            print(f"boundary: read {unit} from {paths[unit]}")
            for line in report["latency"]:
                if " reference " in line:
                    print(f"boundary:   {line}")
        except ReportError as error:
            print(f"boundary: FAILED {error}")
            unreadable += 1

    # Check every chain
    try:
        top = Top()
    except ReportError as error:
        sys.exit(f"boundary: {error}")
    failed = 0
    for row in rows:
        chain = " > ".join([row["driver"]] + row["through"] + [row["load"]])
        if row["closed"] == "open":
            print(f"FAILED  open     {chain}  (logic in tgr_top that no report times)")
            failed += 1
            continue
        try:
            margin, parts, wire, path, element = check_row(row, reports, top)
        except ReportError as error:
            print(f"FAILED  missing  {chain}  ({error})")
            failed += 1
            continue
        detail = " + ".join(f"{part:.0f}" for part in parts) + f" + {wire:.0f} wire"
        if row["top"]:
            detail += f" + {row['top']:.0f} top"
        detail += f" + {SKEW:.0f} skew"
        if element:
            detail += f", {element}"
        if any(step.endswith("]") for step in path):
            detail += ", worst bits " + " > ".join(path)
        status = "ok    " if margin >= 0 else "FAILED"
        failed += margin < 0
        print(f"{status}  {margin:+7.1f}  {chain}  ({detail})")

    print(f"boundary: {len(rows)} chains at the {args.stage} stage, {failed} failed, "
          f"{unreadable} of {len(paths)} reports unreadable")
    passed = failed == 0 and unreadable == 0
    print("boundary: passed" if passed else "boundary: failed")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
