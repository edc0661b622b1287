# Runs of 2 to 16 sectors, each but the last cut with a chance of 0.8, at
# ratio 0.99 and at ratio 0.5, drawn as for the episodes of tb_reclaim.
channel density=2.0 snr=30 jitter=1% seed=832 data=832
zone 5 ratio=0.99 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 6 ratio=0.5 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
cut runs=4 zone=5 other=6 lba=40000
