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


class ReportError(Exception):
    pass


def bus(name):
    return re.sub(r"\[\d+\]$", "", name)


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


def keep_bit(table, name, slack):
    match = re.match(r"(.*)\[(\d+)\]$", name)
    if match:
        keep_worst(table.setdefault(match.group(1), {}), int(match.group(2)), slack)


def top_nets():
    """Return the net of tgr_top on each port of each unit instance."""
    with open(os.path.join(REPO, "rtl", "tgr_top.sv")) as handle:
        text = re.sub(r"//.*", "", handle.read())
    nets = {}
    for module, body in re.findall(r"\b(tgr_\w+)\s+u_\w+\s*\((.*?)\);", text, flags=re.S):
        for port, net in re.findall(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", body):
            nets[(module, port)] = net
    return nets


def unit_sources(unit):
    """Return the files that the layout of a unit is built from, in path order."""
    with open(os.path.join(REPO, "rtl", "tgr_top.f")) as handle:
        listed = [line.strip() for line in handle if line.strip().endswith(".sv")]
    modules = {os.path.basename(path)[:-3]: path for path in listed}
    if unit not in modules:
        sys.exit(f"boundary: {unit} is not a module of rtl/tgr_top.f")

    # Follow the instances down from the unit
    found = {"tgr_pkg", unit}
    pending = [unit]
    while pending:
        with open(os.path.join(REPO, modules[pending.pop()])) as handle:
            text = re.sub(r"//.*", "", re.sub(r"/\*.*?\*/", "", handle.read(), flags=re.S))
        for module in modules:
            if module not in found and re.search(rf"\b{module}\s*(#|\w+\s*[(\[])", text):
                found.add(module)
                pending.append(module)
    return sorted([modules[module] for module in found] + ["syn/config.mk", "syn/constraint.sdc"])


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
    """Return the worst slack of every output, input and input-to-output pair."""
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    outputs, inputs, through = {}, {}, {}
    out_bits, in_bits, thru_bits = {}, {}, {}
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
            elif len(fields) == 3 and fields[0] == "out":
                keep_worst(outputs, bus(fields[1]), to_slack(fields[2], where))
                keep_bit(out_bits, fields[1], to_slack(fields[2], where))
            elif len(fields) == 3 and fields[0] == "in":
                keep_worst(inputs, bus(fields[1]), to_slack(fields[2], where))
                keep_bit(in_bits, fields[1], to_slack(fields[2], where))
            elif len(fields) == 4 and fields[0] == "thru":
                key = (bus(fields[1]), bus(fields[2]))
                keep_worst(through, key, to_slack(fields[3], where))
                keep_bit(thru_bits.setdefault(key, {}), fields[1], to_slack(fields[3], where))
            else:
                raise ReportError(f"{where}: unparsed line '{line.rstrip()}'")
    if not ended:
        raise ReportError(f"{path} has no end mark, the report is incomplete")
    if period is None or abs(period - PERIOD) > 0.05:
        raise ReportError(f"{path}: period {period} differs from {PERIOD}")
    return {"out": outputs, "in": inputs, "thru": through, "stamp": stamp, "latency": latency,
            "out_bits": out_bits, "in_bits": in_bits, "thru_bits": thru_bits}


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


def figure(reports, unit, kind, key, what):
    if unit not in reports:
        raise ReportError(f"no usable report for {unit}")
    table = reports[unit][kind]
    if key not in table:
        raise ReportError(f"{unit} report has no {what}")
    if table[key] is None:
        raise ReportError(f"{unit} report has no timed path for {what}")
    return table[key]


def bit_pair(row, reports, nets):
    """Return the worst bit of a direct connection as (start, end, bit), or None.

    A driver bus and a load bus on the same whole net of tgr_top carry each bit
    from one port to the other, so their slacks are paired bit by bit."""
    driver, source = split(row["driver"])
    load, sink = split(row["load"])
    if row["through"] or row["top"] or driver == "top":
        return None
    net = nets.get((driver, source))
    if not net or not re.fullmatch(r"\w+", net) or nets.get((load, sink)) != net:
        return None
    if driver not in reports or load not in reports:
        return None
    outs = reports[driver]["out_bits"].get(source)
    ins = reports[load]["in_bits"].get(sink)
    if not outs or not ins or set(outs) != set(ins):
        return None
    if any(outs[bit] is None or ins[bit] is None for bit in outs):
        return None
    worst = None
    for bit in sorted(outs):
        start = PERIOD - IO_DELAY - outs[bit]
        end = PERIOD - IO_DELAY - ins[bit]
        if worst is None or start + end > worst[0] + worst[1]:
            worst = (start, end, bit)
    return worst


def first_pair(row, reports, nets):
    """Return the worst bit from a driver through the first unit of a chain.

    The pairing is the one of bit_pair, applied to the driver and the source
    port of the first path through a unit, as (start, delay, bit), or None."""
    driver, source = split(row["driver"])
    if not row["through"] or driver == "top":
        return None
    unit, ports = split(row["through"][0])
    entry, _, exit_port = ports.partition(":")
    net = nets.get((driver, source))
    if not net or not re.fullmatch(r"\w+", net) or nets.get((unit, entry)) != net:
        return None
    if driver not in reports or unit not in reports:
        return None
    outs = reports[driver]["out_bits"].get(source)
    paths = reports[unit]["thru_bits"].get((entry, exit_port), {}).get(entry)
    if not outs or not paths or not set(paths) <= set(outs):
        return None
    if any(outs[bit] is None or paths[bit] is None for bit in paths):
        return None
    worst = None
    for bit in sorted(paths):
        start = PERIOD - IO_DELAY - outs[bit]
        delay = PERIOD - 2 * IO_DELAY - paths[bit]
        if worst is None or start + delay > worst[0] + worst[1]:
            worst = (start, delay, bit)
    return worst


def check_row(row, reports, nets):
    """Return the margin of one chain and the parts that make it up."""
    paired = bit_pair(row, reports, nets)
    if paired:
        start, end, bit = paired
        total = start + end + WIRE + SKEW
        return PERIOD - total, [start, end], WIRE, bit
    unit, port = split(row["driver"])
    hops = row["through"]
    first = first_pair(row, reports, nets)
    if first:
        start, delay, bit = first
        parts = [start, delay]
        hops = hops[1:]
    elif unit == "top":
        parts = [IO_DELAY]
    else:
        parts = [PERIOD - IO_DELAY - figure(reports, unit, "out", port, f"output {port}")]
    for hop in hops:
        unit, ports = split(hop)
        source, _, sink = ports.partition(":")
        slack = figure(reports, unit, "thru", (source, sink), f"path {source} to {sink}")
        parts.append(PERIOD - 2 * IO_DELAY - slack)
    unit, port = split(row["load"])
    parts.append(PERIOD - IO_DELAY - figure(reports, unit, "in", port, f"input {port}"))
    wire = WIRE * (len(row["through"]) + 1)
    total = sum(parts) + wire + row["top"] + SKEW
    return PERIOD - total, parts, wire, first[2] if first else None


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
            if unit == "top":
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
    nets = top_nets()
    failed = 0
    for row in rows:
        chain = " > ".join([row["driver"]] + row["through"] + [row["load"]])
        if row["closed"] == "open":
            print(f"FAILED  open     {chain}  (logic in tgr_top that no report times)")
            failed += 1
            continue
        try:
            margin, parts, wire, bit = check_row(row, reports, nets)
        except ReportError as error:
            print(f"FAILED  missing  {chain}  ({error})")
            failed += 1
            continue
        detail = " + ".join(f"{part:.0f}" for part in parts) + f" + {wire:.0f} wire"
        if row["top"]:
            detail += f" + {row['top']:.0f} top"
        detail += f" + {SKEW:.0f} skew"
        if bit is not None:
            detail += f", worst bit [{bit}]"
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
