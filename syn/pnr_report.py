#!/usr/bin/env python3
import re
import sys
from pathlib import Path

PORTS = r"\[get_ports (?:\{([^}]*)\}|([^\s\]]+))\]"
PERIOD = 3125.0
CORNERS = ("WC", "BC")
RESET = "i_rst_n"
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing")


def read(path):
    if not path.is_file():
        raise LookupError(f"{path.name} is missing")
    return path.read_text(errors="replace")


def find(pattern, text, missing):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise LookupError(missing)
    return found


def routing(corners):
    counts = find(r"^nets (\d+) unrouted (\d+)$", corners, "6_corners.rpt has no net count")
    nets, unrouted = map(int, counts[0])
    return nets > 0 and unrouted == 0, f"{nets} nets of two or more pins, {unrouted} without wires"


def opens(wiring):
    faults = int(find(r"^wiring faults (\d+)$", wiring, "6_wiring.rpt has no fault count")[0])
    return faults == 0, f"{faults} opens, dead ends, rings or joints"


def drc(log, listing):
    if "Complete detail routing" not in log:
        raise LookupError("5_2_route.log does not end its detail routing")
    counts = find(r"Number of violations = (\d+)\.", log, "5_2_route.log has no violation count")
    final = int(counts[-1])
    listed = len(re.findall(r"^\s*violation type", listing, re.MULTILINE))
    return final == 0 and listed == 0, \
        f"{final} violations after the last iteration, {listed} in 5_route_drc.rpt"


def slack(corners, corner, kind):
    pattern = rf"^{corner} {kind} worst (\S+) tns (\S+) from (\S+) to (\S+)$"
    line = find(pattern, corners, f"6_corners.rpt has no {corner} {kind} line")[0]
    worst, total, start, end = line
    return 0 <= float(worst) < float("inf"), \
        f"worst {float(worst):.1f} ps, tns {float(total):.1f} ps, from {start} to {end}"


def clock_period(sdc):
    clocks = find(r"^create_clock .*-period (\S+)", sdc, "6_final.sdc has no clock period")
    periods = sorted({float(period) for period in clocks})
    listed = ", ".join(f"{period:g}" for period in periods)
    return periods == [PERIOD], f"clock periods {listed} ps in 6_final.sdc, target {PERIOD:g} ps"


# The reset is cut in synthesis and taken back before clock tree synthesis, so the final
# constraints must hold no exception on it and every corner must time it.
def reset_timed(sdc, corners):
    cut = [line.strip() for line in sdc.splitlines()
           if line.split()[:1] and line.split()[0] in EXCEPTIONS and RESET in line]
    figures, untimed = [], []
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            line = find(rf"^{corner} reset_{kind} (untimed|worst (\S+) to (\S+))$", corners,
                        f"6_corners.rpt has no {corner} reset_{kind} line")[0]
            if line[0] == "untimed":
                untimed.append(f"{corner} {kind}")
            else:
                figures.append(f"{corner} {kind} {float(line[1]):.1f} ps")
    if cut or untimed:
        return False, f"exceptions {'; '.join(cut) or 'none'}, untimed {', '.join(untimed) or 'none'}"
    return True, f"no exception in 6_final.sdc, worst {', '.join(figures)}"


def ports(netlist):
    declared = {}
    with netlist.open(errors="replace") as lines:
        for line in lines:
            found = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);", line)
            if not found and declared and line.strip():
                break
            if found and found[2]:
                low, high = sorted((int(found[2]), int(found[3])))
                declared.update((f"{found[4]}[{bit}]", found[1]) for bit in range(low, high + 1))
            elif found:
                declared[found[4]] = found[1]
    return declared


def port_delays(sdc, netlist):
    if not netlist.is_file():
        raise LookupError(f"{netlist.name} is missing")
    clocked = find(rf"^create_clock .*{PORTS}", sdc, "6_final.sdc has no clock on a port")
    clocks = {name for braced, bare in clocked for name in (braced or bare).split()}
    given = set()
    for kind, options, braced, bare in re.findall(
            rf"^set_(input|output)_delay (.*){PORTS}$", sdc, re.MULTILINE):
        sides = [side for side in ("min", "max") if f"-{side} " in options] or ["min", "max"]
        given.update((name, kind, side) for name in (braced or bare).split() for side in sides)
    declared = {name: kind for name, kind in ports(netlist).items() if name not in clocks}
    missing = [f"{name} -{side}" for name, kind in sorted(declared.items())
               for side in ("min", "max") if (name, kind, side) not in given]
    detail = f"{len(declared)} ports besides the clock, {len(missing)} delays missing"
    return declared and not missing, detail + "".join(f", {name}" for name in missing[:5])


def main():
    work, name = Path(sys.argv[1]), sys.argv[2]
    results, reports, logs = (work / folder / "asap7" / name / "base"
                              for folder in ("results", "reports", "logs"))
    passed = []

    def check(label, verdict):
        try:
            ok, detail = verdict()
        except (LookupError, ValueError, OSError) as error:
            ok, detail = False, str(error)
        passed.append(bool(ok))
        print(f"{'PASS' if ok else 'FAIL'} pnr_{name}_{label} ({detail})")

    corners = lambda: read(reports / "6_corners.rpt")
    check("routed", lambda: routing(corners()))
    check("opens", lambda: opens(read(reports / "6_wiring.rpt")))
    check("drc", lambda: drc(read(logs / "5_2_route.log"), read(reports / "5_route_drc.rpt")))
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            check(f"{kind}_{corner}", lambda corner=corner, kind=kind:
                  slack(corners(), corner, kind))
    # one SDC command a line
    sdc = lambda: read(results / "6_final.sdc").replace("\\\n", " ")
    check("clock_period", lambda: clock_period(sdc()))
    check("reset_timed", lambda: reset_timed(sdc(), corners()))
    check("port_delays", lambda: port_delays(sdc(), results / "6_final.v"))
    sys.exit(0 if all(passed) else 1)


if __name__ == "__main__":
    main()
