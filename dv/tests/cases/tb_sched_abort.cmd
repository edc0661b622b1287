# A gap of 8,000 bits between sectors places the younger sector 1's first
# decoder pass so that hard sector 0 finishes its iterative pass before the
# younger pass writes out, and the younger pass is abandoned and restarted
channel density=2.0 snr=24 jitter=2% gap=8000 wedge=8000 seed=130
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=3000 len=4000 snr=12
burst sector=2 start=3000 len=4000 snr=12
read zone=14 count=4 lba=30000
