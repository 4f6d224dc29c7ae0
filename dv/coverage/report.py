import argparse
import glob
import re
import sys
from collections import defaultdict

KINDS = ("line", "branch")
DUT = "tb_top.u_dut"


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            body, count = text.rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01")[1:])
            points.append((fields, int(count)))
    return points


def copy_name(hier):
    if hier == DUT:
        return "mpc_top"
    if not hier.startswith(DUT + "."):
        sys.exit(f"coverage point outside the design: {hier}")
    if "*" in hier:
        sys.exit(f"module copies were merged ({hier}), build with --coverage-per-instance")
    return hier[len(DUT) + 1:]


def read_exclusions(path):
    entries = []
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(
                r"(\S+):(\d+)(?:-(\d+))?((?:\s+(?:build|copy|point)=\S+)*)\s+(\S.*)", text)
            if not match:
                sys.exit(f"{path}:{number}: expected FILE:LINE[-LINE] [build=..] [copy=..] "
                         "[point=..] and a reason")
            scope = dict(item.split("=", 1) for item in match.group(4).split())
            entries.append({
                "file": match.group(1),
                "first": int(match.group(2)),
                "last": int(match.group(3) or match.group(2)),
                "builds": scope.get("build", "*").split(","),
                "copies": scope.get("copy", "*").split(","),
                "points": scope.get("point", "*").split(","),
                "number": number,
                "used": 0,
            })
    return entries


# only * is a wildcard, so a copy reads as its hierarchy (g_stage[0].u_stage)
def matches(text, patterns):
    return any(re.fullmatch(re.escape(p).replace(r"\*", ".*"), text) for p in patterns)


def waiver(exclusions, build, name, line, copy, point):
    for entry in exclusions:
        if (entry["file"] == name and entry["first"] <= line <= entry["last"]
                and matches(build, entry["builds"]) and matches(copy, entry["copies"])
                and matches(point, entry["points"])):
            return entry
    return None


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


class Tally:
    def __init__(self):
        self.files = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
        self.excluded = 0
        self.missed = []

    def add(self, name, kind, hit):
        cell = self.files[name][kind]
        cell[1] += 1
        cell[0] += hit

    def total(self, kind=None):
        kinds = KINDS if kind is None else (kind,)
        hit = sum(cells[k][0] for cells in self.files.values() for k in kinds)
        size = sum(cells[k][1] for cells in self.files.values() for k in kinds)
        return hit, size

    def table(self, title):
        rows = [title, "file                          blocks               branches             total"]
        for name in sorted(set(glob.glob("rtl/*.v")) | set(self.files)):
            cells = self.files.get(name)
            if not cells or cells["line"][1] + cells["branch"][1] == 0:
                rows.append(f"{name:29s} no points (wiring only or not instantiated)")
                continue
            text = [f"{h:5d}/{s:<5d} {percent(h, s)}" for h, s in (cells[k] for k in KINDS)]
            both = [cells["line"][0] + cells["branch"][0], cells["line"][1] + cells["branch"][1]]
            rows.append(f"{name:29s} {text[0]}   {text[1]}   {percent(*both)}")
        text = [f"{h:5d}/{s:<5d} {percent(h, s)}" for h, s in (self.total(k) for k in KINDS)]
        rows.append(f"{'total':29s} {text[0]}   {text[1]}   {percent(*self.total())}")
        rows.append(f"excluded points: {self.excluded}, uncovered points: {len(self.missed)}")
        return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("builds", nargs="+", metavar="BUILD=DATA,RESET_DATA")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    per_build = {}
    merged = {}
    waived_hits = []

    random_hits = 0
    for item in args.builds:
        build, paths = item.split("=", 1)
        path, reset_path = paths.split(",")
        tally = Tally()
        per_build[build] = tally
        seen = set()
        after_reset = {}
        for fields, count in read_points(reset_path):
            key = (fields.get("f", ""), fields.get("l"), fields.get("n", ""), fields.get("t"),
                   fields.get("o", ""), fields.get("h", ""))
            after_reset[key] = count
        for fields, count in read_points(path):
            name = fields.get("f", "")
            kind = fields.get("t")
            if kind not in KINDS or not re.fullmatch(r"rtl/[^/]+\.v", name):
                continue
            line = int(fields["l"])
            copy = copy_name(fields.get("h", ""))
            key = (name, line, fields.get("n", ""), kind, fields.get("o", ""), copy)
            if key in seen:
                sys.exit(f"{path}: point {key} appears twice")
            seen.add(key)

            # a source point counts once over every copy and build, waived only where every
            # copy of it is waived
            source = key[:5]
            state = merged.setdefault(source, [0, True])
            state[0] += count

            entry = waiver(exclusions, build, name, line, copy, fields.get("o", ""))
            if entry:
                entry["used"] += 1
                tally.excluded += 1
                reset_key = (name, fields["l"], fields.get("n", ""), kind, fields.get("o", ""),
                             fields.get("h", ""))
                if after_reset.get(reset_key, 0) > 0:
                    waived_hits.append((entry["number"], build, copy, name, line, kind))
                elif count > 0:
                    random_hits += 1
                continue
            state[1] = False
            tally.add(name, kind, count > 0)
            if count == 0:
                tally.missed.append((build, copy, name, line, kind, fields.get("o", ""),
                                     fields.get("S", "")))

    stale = [entry for entry in exclusions if entry["used"] == 0]
    if stale:
        sys.exit(f"{args.exclusions}:{stale[0]['number']}: entry matches no coverage point")
    if waived_hits:
        number, build, copy, name, line, kind = waived_hits[0]
        sys.exit(f"{args.exclusions}:{number}: waived point hit in build {build}, "
                 f"{copy} {name}:{line} {kind}")

    total = Tally()
    for (name, line, column, kind, comment), (count, waived) in merged.items():
        if waived:
            total.excluded += 1
            continue
        total.add(name, kind, count > 0)
        if count == 0:
            total.missed.append(("all", "*", name, line, kind, comment, ""))

    rows = []
    for build, tally in per_build.items():
        rows += tally.table(f"build {build}, every module copy counted apart")
        rows.append("")
    rows += total.table("all builds, each source point counted once over its copies and builds")
    rows.append("")
    rows.append(f"waived points reached only from a random start state: {random_hits}")
    rows.append("blocks: statement blocks entered at least once")
    rows.append("branches: if, else, case item and ?: arms taken at least once")
    rows.append("")

    # summary, ready to paste as a list table
    summary = [
        "coverage                                      blocks   branches   total",
    ]
    failed = []
    for build, tally in list(per_build.items()) + [("all", total)]:
        label = ("all builds, source points merged" if build == "all"
                 else f"build {build}, per copy")
        figures = [percent(*tally.total(k)) for k in KINDS] + [percent(*tally.total())]
        summary.append(f"{label:44s} {figures[0]:>7s} {figures[1]:>9s} {figures[2]:>8s}")
        hit, size = tally.total()
        if size == 0 or 100.0 * hit / size < args.minimum:
            failed.append(build)
    rows += summary

    with open(args.report, "w") as report:
        report.write("\n".join(rows) + "\n")
    with open(args.uncovered, "w") as listing:
        for build, tally in list(per_build.items()) + [("all", total)]:
            for _, copy, name, line, kind, comment, span in sorted(tally.missed):
                listing.write(f"{build} {copy} {name}:{line} {kind} {comment} {span}\n")
    print("\n".join(rows))

    if failed:
        print(f"coverage below {args.minimum:g}% in: {' '.join(failed)}")
        sys.exit(2)


main()
