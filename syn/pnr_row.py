import re
import sys

layout, row_file, time_file = sys.argv[1:4]

fields = open(row_file).read().replace("{", "").replace("}", "").split()
design, cells, macros, die = fields[:4]
slacks = [float(value) for value in fields[4:8]]
drc_count, unrouted = int(fields[8]), int(fields[9])
start, end = fields[10:12]

# wall time and peak resident memory of the flow, from /usr/bin/time -v
times = open(time_file).read()
wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (?:(\d+):)?(\d+):([\d.]+)", times)
peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", times)
if wall is None or peak is None:
    sys.exit(f"{time_file}: no wall time or peak memory")
minutes = int(wall.group(1) or 0) * 60 + int(wall.group(2)) + float(wall.group(3)) / 60
peak_gb = int(peak.group(1)) / 2**20

met = min(slacks) >= 0 and drc_count == 0 and unrouted == 0
print(layout, cells, macros, die, *[f"{value:.1f}" for value in slacks], drc_count, unrouted,
      f"{minutes:.0f}", f"{peak_gb:.1f}", "met" if met else "missed", start, end)
