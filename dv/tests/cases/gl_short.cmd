# Three sectors with a servo wedge splitting the second, then one sector
# written, for the simulation of the block netlist
channel density=2.0 snr=24 jitter=2% seed=301 data=301
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=3 split=1@1874 lba=30000
write zone=14 count=1 lba=30100
