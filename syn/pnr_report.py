#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

TARGET_PERIOD = 3125.0
CORNERS = ("WC", "BC")
RESET_PORT = "i_rst_n"


class Unreadable(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Unreadable(f"{path.name} is missing")
    return path.read_text(errors="replace")


def unescape(name):
    return name.replace("\\", "")


# DEF
def read_def(path):
    if not path.is_file():
        raise Unreadable(f"{path.name} is missing")
    pins = {}
    nets = []
    declared = {}
    section = None
    statement = []
    with path.open(errors="replace") as lines:
        for line in lines:
            words = line.split()
            if not words:
                continue
            if section is None:
                if words[0] in ("PINS", "NETS") and len(words) == 3:
                    section = words[0]
                    declared[section] = int(words[1])
                continue
            if words[0] == "END" and words[1:2] == [section]:
                if statement:
                    raise Unreadable(f"unfinished {section} statement in {path.name}")
                section = None
                continue
            statement.extend(words)
            if words[-1] != ";":
                continue
            if statement[0] != "-":
                raise Unreadable(f"unparsed {section} line in {path.name}: {line.strip()}")
            if section == "PINS":
                name = unescape(statement[1])
                direction = use = None
                for index, word in enumerate(statement[:-1]):
                    if word == "DIRECTION":
                        direction = statement[index + 1]
                    elif word == "USE":
                        use = statement[index + 1]
                pins[name] = (direction, use)
            else:
                nets.append(net_state(statement))
            statement = []
    for name, count in (("PINS", len(pins)), ("NETS", len(nets))):
        if name not in declared:
            raise Unreadable(f"{path.name} has no {name} section")
        if declared[name] != count:
            raise Unreadable(f"{path.name} declares {declared[name]} {name} and holds {count}")
    return pins, nets


def net_state(statement):
    """Returns (name, terminal count, routed) of one NETS statement."""
    terminals = 0
    index = 2
    while index < len(statement) and statement[index] == "(":
        terminals += 1
        index = statement.index(")", index) + 1
    routed = any(word in ("ROUTED", "FIXED", "COVER") for word in statement[index:])
    return unescape(statement[1]), terminals, routed


# SDC
SDC_IGNORED = {"current_design", "set_clock_uncertainty", "set_propagated_clock", "set_load",
               "set_units", "set_clock_transition", "set_clock_latency"}
SDC_EXCEPTIONS = {"set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
                  "set_disable_timing"}


def sdc_statements(text):
    joined = re.sub(r"\\\n", " ", text)
    for line in joined.splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            yield line


def ports_of(statement):
    names = []
    for braced, bare in re.findall(r"get_ports\s+(?:\{([^}]*)\}|([^\s\]]+))", statement):
        names.extend(unescape(name) for name in (braced or bare).split())
    return names


def read_sdc(path):
    clocks = {}
    delays = {}
    exceptions = []
    for statement in sdc_statements(read_text(path)):
        command = statement.split()[0]
        if command == "create_clock":
            period = re.search(r"-period\s+(\S+)", statement)
            if not period:
                raise Unreadable(f"unparsed line in {path.name}: {statement}")
            clocks[float(period.group(1))] = ports_of(statement)
        elif command in ("set_input_delay", "set_output_delay"):
            ports = ports_of(statement)
            if not ports:
                raise Unreadable(f"unparsed line in {path.name}: {statement}")
            words = statement.split()
            sides = [side for side in ("min", "max") if f"-{side}" in words] or ["min", "max"]
            kind = command.split("_")[1]
            for port in ports:
                for side in sides:
                    delays.setdefault(port, set()).add((kind, side))
        elif command in SDC_EXCEPTIONS:
            exceptions.append(statement)
        elif command not in SDC_IGNORED:
            raise Unreadable(f"unparsed line in {path.name}: {statement}")
    return clocks, delays, exceptions


# CORNER REPORT
def read_corners(path):
    checks = {}
    resets = {}
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        found = re.fullmatch(
            r"(\w+) (setup|hold) worst (\S+) tns (\S+) from (\S+) to (\S+)", line.strip())
        if found:
            corner, check, worst, total, start, end = found.groups()
            checks[corner, check] = (float(worst), float(total), start, end)
            continue
        found = re.fullmatch(r"(\w+) reset_(setup|hold) worst (\S+) to (\S+)", line.strip())
        if found:
            corner, check, worst, end = found.groups()
            resets[corner, check] = (float(worst), end)
            continue
        found = re.fullmatch(r"(\w+) reset_(setup|hold) untimed", line.strip())
        if found:
            resets[found.groups()] = None
            continue
        raise Unreadable(f"unparsed line in {path.name}: {line.strip()}")
    return checks, resets


# STAGE LOGS
def stage_times(logs):
    stages = []
    for log in sorted(logs.glob("[0-9]_*.log")):
        found = re.search(r"Elapsed time: (\S+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                          log.read_text(errors="replace"))
        if not found:
            continue
        seconds = 0.0
        for part in found.group(1).split(":"):
            seconds = seconds * 60 + float(part)
        stages.append((log.stem, seconds, int(found.group(2)) / 1024 ** 2))
    if not stages:
        raise Unreadable("no stage log has its run time")
    return stages


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py WORK_DIR DESIGN_NICKNAME")
    work = Path(sys.argv[1])
    name = sys.argv[2]
    results = work / "results" / "asap7" / name / "base"
    reports = work / "reports" / "asap7" / name / "base"
    logs = work / "logs" / "asap7" / name / "base"
    verdicts = []

    def verdict(check, passed, detail):
        verdicts.append(passed)
        print(f"{'PASS' if passed else 'FAIL'} pnr_{name}_{check} ({detail})")

    def guarded(check, body):
        try:
            body()
        except (Unreadable, ValueError, KeyError, IndexError, OSError) as error:
            verdict(check, False, str(error) or type(error).__name__)

    # ROUTING
    def routing():
        pins, nets = read_def(results / "6_final.def")
        unrouted = [net for net, terminals, routed in nets if terminals >= 2 and not routed]
        wired = sum(1 for _, terminals, _ in nets if terminals >= 2)
        detail = f"{wired} nets of two or more pins in 6_final.def, {len(unrouted)} unrouted"
        if unrouted:
            detail += ", such as " + " ".join(unrouted[:5])
        verdict("routed", not unrouted and wired > 0, detail)
        return pins

    pins = {}

    def routing_step():
        pins.update(routing())

    guarded("routed", routing_step)

    def drc():
        log = read_text(logs / "5_2_route.log")
        if "Complete detail routing" not in log:
            raise Unreadable("5_2_route.log does not end its detail routing")
        counts = re.findall(r"Number of violations = (\d+)\.", log)
        if not counts:
            raise Unreadable("5_2_route.log has no violation count")
        listed = len(re.findall(r"^\s*violation type", read_text(reports / "5_route_drc.rpt"),
                                re.MULTILINE))
        final = int(counts[-1])
        verdict("drc", final == 0 and listed == 0,
                f"{final} violations after the last iteration, {listed} in 5_route_drc.rpt")

    guarded("drc", drc)

    # TIMING
    constraints = {}

    def timing():
        clocks, delays, exceptions = read_sdc(results / "6_final.sdc")
        constraints.update(clocks=clocks, delays=delays, exceptions=exceptions)
        periods = sorted(clocks)
        verdict("clock_period", periods == [TARGET_PERIOD],
                f"clock periods {', '.join(f'{period:g}' for period in periods)} ps in 6_final.sdc,"
                f" target {TARGET_PERIOD:g} ps")

    guarded("clock_period", timing)

    corner_data = {}

    def corners():
        checks, resets = read_corners(reports / "6_corners.rpt")
        corner_data.update(checks=checks, resets=resets)

    guarded("corners", corners)
    for corner in CORNERS:
        for check in ("setup", "hold"):
            def slack(corner=corner, check=check):
                if "checks" not in corner_data:
                    raise Unreadable("6_corners.rpt could not be read")
                if (corner, check) not in corner_data["checks"]:
                    raise Unreadable(f"6_corners.rpt has no {corner} {check} line")
                worst, total, start, end = corner_data["checks"][corner, check]
                verdict(f"{check}_{corner}", worst >= 0 and worst != float("inf"),
                        f"worst {worst:.1f} ps, tns {total:.1f} ps, from {start} to {end}")
            guarded(f"{check}_{corner}", slack)

    def port_delays():
        if not pins:
            raise Unreadable("no ports were read from 6_final.def")
        if "delays" not in constraints:
            raise Unreadable("6_final.sdc could not be read")
        clock_ports = {port for ports in constraints["clocks"].values() for port in ports}
        missing = []
        for port, (direction, use) in sorted(pins.items()):
            if port in clock_ports or use in ("POWER", "GROUND"):
                continue
            kind = {"INPUT": "input", "OUTPUT": "output"}.get(direction)
            if kind is None:
                missing.append(f"{port} (direction {direction})")
                continue
            for side in ("min", "max"):
                if (kind, side) not in constraints["delays"].get(port, set()):
                    missing.append(f"{port} -{side}")
        signal = sum(1 for port, (_, use) in pins.items()
                     if port not in clock_ports and use not in ("POWER", "GROUND"))
        detail = (f"{signal} signal ports in 6_final.def, clock port "
                  f"{' '.join(sorted(clock_ports))} left out, {len(missing)} delays missing")
        if missing:
            detail += ", such as " + " ".join(missing[:5])
        verdict("port_delays", not missing and signal > 0, detail)

    guarded("port_delays", port_delays)

    def reset():
        if "exceptions" not in constraints or "resets" not in corner_data:
            raise Unreadable("6_final.sdc or 6_corners.rpt could not be read")
        cut = [statement for statement in constraints["exceptions"] if RESET_PORT in statement]
        untimed = [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold")
                   if corner_data["resets"].get((corner, check)) is None]
        figures = ", ".join(
            f"{corner} {check} {corner_data['resets'][corner, check][0]:.1f} ps"
            for corner in CORNERS for check in ("setup", "hold")
            if corner_data["resets"].get((corner, check)))
        if cut or untimed:
            verdict("reset_timed", False,
                    f"exceptions {cut or 'none'}, untimed {', '.join(untimed) or 'none'}")
        else:
            verdict("reset_timed", True, f"no exception in 6_final.sdc, worst {figures}")

    guarded("reset_timed", reset)

    # FIGURES
    def figures():
        metrics = json.loads(read_text(logs / "6_report.json"))
        needed = ["finish__design__die__area", "finish__design__core__area",
                  "finish__design__instance__utilization",
                  "finish__design__instance__count__stdcell",
                  "finish__design__instance__area__stdcell",
                  "finish__design__instance__count__macros",
                  "finish__design__instance__area__macros"]
        absent = [key for key in needed if key not in metrics]
        if absent:
            raise Unreadable(f"6_report.json lacks {', '.join(absent)}")
        stages = stage_times(logs)
        print(f"figures of {name}:")
        print(f"  die {metrics['finish__design__die__area']:.0f} um2,"
              f" core {metrics['finish__design__core__area']:.0f} um2,"
              f" utilization {100 * metrics['finish__design__instance__utilization']:.1f}%")
        print(f"  {metrics['finish__design__instance__count__stdcell']} standard cells"
              f" of {metrics['finish__design__instance__area__stdcell']:.0f} um2"
              f" ({metrics.get('finish__design__instance__count__class:fill_cell', 0)} fill,"
              f" {metrics.get('finish__design__instance__count__class:sequential_cell', 0)}"
              f" registers), {metrics['finish__design__instance__count__macros']} macros"
              f" of {metrics['finish__design__instance__area__macros']:.0f} um2")
        for (corner, check), (worst, total, _, _) in sorted(corner_data.get("checks", {}).items()):
            print(f"  {corner} {check}: worst {worst:.1f} ps, tns {total:.1f} ps")
        for stage, seconds, peak in stages:
            print(f"  {stage}: {seconds:.0f} s, peak {peak:.1f} GB")
        print(f"  all stages: {sum(seconds for _, seconds, _ in stages) / 60:.1f} min,"
              f" peak {max(peak for _, _, peak in stages):.1f} GB")

    guarded("figures", figures)

    sys.exit(0 if verdicts and all(verdicts) else 1)


if __name__ == "__main__":
    main()
