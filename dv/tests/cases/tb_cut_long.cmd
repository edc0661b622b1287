# The cut reads of tb_cut_pre and tb_cut_run at length: pairs of a read cut
# in its preamble and a read at the same or at another step, at ratios 0.9375
# and 0.99 against 0.5, reads of four sectors each cut in its preamble, and
# runs of cut reads and of one-cycle fragments.
channel density=2.0 snr=30 jitter=1% seed=711 data=711
zone 5 ratio=0.9375 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 6 ratio=0.5 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 7 ratio=0.99 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
cut pairs=96 zone=5 other=6 lba=10000
cut pairs=32 zone=7 other=6 lba=11000
cut sectors=4 zone=5 other=6 lba=12000
cut sectors=4 zone=7 other=5 lba=12100
cut run=3 zone=5 lba=12200
cut run=6 zone=7 lba=12300
cut short=3 zone=5 lba=12400
cut short=8 zone=5 lba=12500
