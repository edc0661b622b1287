# Reads of one sector cut in their preambles with each gate four cycles after
# the last fell, then reads whose gates are high for one cycle every five
# cycles, three in a row and eight in a row, the most reads that may be
# outstanding. Each run is followed by a read of the same zone, four cycles
# after its last fall where the buffer has a slot left for it.
channel density=2.0 snr=30 jitter=1% seed=709 data=709
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
cut run=3 zone=5 lba=5200
cut short=3 zone=5 lba=5250
cut short=8 zone=5 lba=5300
