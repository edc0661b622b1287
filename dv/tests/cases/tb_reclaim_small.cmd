# Episodes of a whole sector, one to SLOTS + 1 sectors cut in their preambles
# (bits 8 to 127) or in their data (bits 300 to 3,300), and a whole sector, at
# ratio 0.99 and at ratio 0.5. The testbench draws each episode's command
# form, zones, gaps, takes, cuts and disk speed from the test's seed.
channel density=2.0 snr=30 jitter=1% seed=822 data=822
zone 5 ratio=0.99 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 6 ratio=0.5 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
cut reclaim=10 zone=5 other=6 lba=20000
