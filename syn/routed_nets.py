import sys

from openroad import Design, Tech

# run as openroad -python -exit syn/routed_nets.py FINAL_ODB
tech = Tech()
design = Design(tech)
design.readDb(sys.argv[1])
signal = 0
bare = []
for net in design.getBlock().getNets():
    if net.getSigType() in ("POWER", "GROUND"):
        continue
    if len(net.getITerms()) + len(net.getBTerms()) < 2:
        continue
    signal += 1
    if net.getWire() is None:
        bare.append(net.getName())
print(f"signal nets {signal} unrouted {len(bare)}")
for name in bare[:20]:
    print(f"unrouted net {name}")
