# Ratio 0.76: six or seven bauds per cycle in the large build and three or
# four in the small build, at the equalizer and at the gearbox input
channel density=2.0 snr=24 jitter=2% seed=233
zone 20 ratio=0.76 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=20 count=3 lba=35000
