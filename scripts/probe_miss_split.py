#!/usr/bin/env python3
"""Split the aggressor's miss lifetime into its steps from a bll_probe.trace of slice 0."""

import collections
import sys

# mixed takes the tenant's reads of phase 3 as the window, alone the whole of phase 3
path = sys.argv[1]
mode = sys.argv[2] if len(sys.argv) > 2 else "mixed"
AGG, TEN = 2, 1
ev = []
for line in open(path):
    f = line.split()
    ev.append((int(f[0]), int(f[1]), f[2], [int(x) if x.lstrip("-").isdigit() else x for x in f[3:]]))

# Window
if mode == "mixed":
    ten = [c for p, c, k, a in ev if k == "A" and p == 3 and a[1] == TEN]
    lo, hi = min(ten), max(ten)
else:
    ph3 = [c for p, c, k, a in ev if p == 3]
    lo, hi = min(ph3) + 100, max(ph3) - 300
handshakes = [(c, a[1]) for p, c, k, a in ev if k == "A"]
nk = 0
reads = {}      # rob index -> open read
done = []
mshr_open = {}  # mshr -> record
lb_of = {}
mshr_done = []
lb_read = {}    # lb -> read
for p, c, k, a in ev:
    if k == "K":
        arc, part = handshakes[nk]; nk += 1
        reads[a[0]] = dict(part=part, A=arc, K=c, I=None, G=[], T=[], M=None, Q=None, F=None, R=None)
        continue
    if k in "IGTQ":
        r = reads.get(a[0])
        if r is None: continue
        if k == "I" and r["I"] is None: r["I"] = c
        if k == "G": r["G"].append(c)
        if k == "T": r["T"].append((c, a[1]))
        if k == "Q" and r["Q"] is None: r["Q"] = c
        continue
    if k == "F":
        r = reads.get(a[0])
        if r and r["F"] is None: r["F"] = c
        continue
    if k == "R" and a[1] == 1:
        r = reads.pop(a[0], None)
        if r: r["R"] = c; done.append(r)
        continue
    if k == "M":
        r = reads.get(a[0])
        m = dict(M=c, read=r, part=a[3], lb=a[2], E=None, H=None, V1=None, VL=None, X=None, waited=None)
        mshr_open[a[1]] = m
        if r is not None: r["M"] = c; r["mshr"] = m
        continue
    if k == "E":
        m = mshr_open.get(a[0])
        if m and m["E"] is None: m["E"] = c
        continue
    if k == "H":
        m = mshr_open.get(a[0])
        if m and m["H"] is None: m["H"] = c
        continue
    if k == "V":
        m = mshr_open.get(a[0])
        if m:
            if m["V1"] is None: m["V1"] = c
            if a[1] == 1: m["VL"] = c
        continue
    if k == "X":
        m = mshr_open.pop(a[0], None)
        if m:
            m["X"] = c; m["waited"] = a[1]; mshr_done.append(m)
            lb_read[m["lb"]] = dict(m=m, L=None, Z=None)
        continue
    if k == "L":
        x = lb_read.get(a[0])
        if x and x["L"] is None: x["L"] = c; x["m"]["L"] = c
        continue
    if k == "Z":
        x = lb_read.pop(a[0], None)
        if x: x["m"]["Z"] = c
        continue

def mean(v):
    v = [x for x in v if x is not None]
    return (sum(v) / len(v), max(v), len(v)) if v else (float("nan"), 0, 0)

sel = [r for r in done if r["part"] == AGG and lo <= r["A"] < hi and r.get("mshr") and r["mshr"]["X"] is not None]
print(f"{mode}: window {lo}..{hi} ({hi-lo} cycles), aggressor reads with an MSHR: {len(sel)}")
rows = []
def step(name, fn):
    vals = []
    for r in sel:
        try: vals.append(fn(r, r["mshr"]))
        except (TypeError, KeyError): pass
    m, mx, n = mean(vals)
    rows.append((name, m))
    print(f"  {name:44s} {m:6.1f} mean  {mx:4d} max  ({n})")
step("AR handshake to ROB accept", lambda r, m: r["K"] - r["A"])
step("accept to first issue (ingress issue wait)", lambda r, m: r["I"] - r["K"])
step("first issue to last T0 grant", lambda r, m: r["G"][-1] - r["I"])
step("  passes a read", lambda r, m: len(r["G"]))
step("last T0 grant to MSHR allocate (T4)", lambda r, m: m["M"] - r["G"][-1])
step("allocate to egress take (AR issue wait)", lambda r, m: m["E"] - m["M"])
step("egress take to memory AR handshake", lambda r, m: m["H"] - m["E"])
step("memory AR to first R beat (testbench)", lambda r, m: m["V1"] - m["H"])
step("first to last R beat", lambda r, m: m["VL"] - m["V1"])
step("last R beat to MSHR free (fill credit)", lambda r, m: m["X"] - m["VL"])
step("  share that waited for a fill entry", lambda r, m: m["waited"])
step("MSHR lifetime, allocate to free", lambda r, m: m["X"] - m["M"])
step("AR handshake to MSHR free", lambda r, m: m["X"] - r["A"])
step("MSHR free to fill request taken", lambda r, m: m["L"] - m["X"])
step("fill request to FILL_DONE", lambda r, m: m["Z"] - m["L"])
step("MSHR free to target service", lambda r, m: r["Q"] - m["X"])
step("target service to ROB beat", lambda r, m: r["F"] - r["Q"])
step("ROB beat to last R", lambda r, m: r["R"] - r["F"])
step("AR handshake to last R", lambda r, m: r["R"] - r["A"])

# Occupancy over the window
span = hi - lo
occ_m = sum(max(0, min(m["X"], hi) - max(m["M"], lo)) for m in mshr_done if m["part"] == AGG) / span
occ_r = sum(max(0, min(r["R"], hi) - max(r["A"], lo)) for r in done if r["part"] == AGG) / span
occ_v = sum(max(0, min(m["VL"] or m["X"], hi) - max(m["H"] or hi, lo)) for m in mshr_done if m["part"] == AGG) / span
lines = sum(1 for m in mshr_done if m["part"] == AGG and m["H"] is not None and lo <= m["H"] < hi)
print(f"  mean aggressor MSHRs held {occ_m:.1f}, reads AR-to-last-R {occ_r:.1f}, at memory {occ_v:.1f}; "
      f"memory ARs {lines} = {lines/span:.3f} a cycle")
naks = collections.Counter(code for r in sel for _, code in r["T"][:-1])
print("  refusals before the accepting pass:", dict(naks))
