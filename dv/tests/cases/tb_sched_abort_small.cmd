# Small build. Sector 1 is allocated long enough after hard sector 0's
# iterative pass has started that the pulled-in deadline still leaves room
# for sector 0's second decoder pass, and its read gate falls early, so that
# its capture ends shortly before sector 0's iterative pass does. Sector 1's
# first decoder pass is then running, before its write-out, when sector 0
# becomes ready again, and it is abandoned and restarted. The small-build
# reset test uses the same stimulus and resets clk while that first pass runs
# beside sector 0's iterative pass.
channel density=2.0 snr=24 jitter=2% gap=16000 wedge=16000 seed=130
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=3000 len=4000 snr=12
gate drop sector=1 at=20000
burst sector=2 start=3000 len=4000 snr=12
read zone=14 count=4 lba=30000
