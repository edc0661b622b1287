# Small build. A servo wedge splits sector 6 after 500 bytes, while hard
# sector 5's first decoder pass still runs. Sector 6 takes the last free slot
# at its start, so sector 5 gets no later pass, and the large build's split
# after 1,874 bytes comes after that pass has ended.
channel density=2.0 snr=24 jitter=2% seed=125
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=4 start=3000 len=4000 snr=12
burst sector=5 start=3000 len=4000 snr=12
read zone=14 count=8 split=6@500 lba=25000
