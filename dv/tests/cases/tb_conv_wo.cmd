# With one local iteration a pass stops early only on a sector read without
# an error, because the stop rule needs ten clean layers. A sector whose few
# errors the first pass corrects therefore converges without a stop, after
# the extrinsic write-out of a pass that is not final, and the iterative pass
# that began beside that write-out is cut when the pass converges. Sectors
# 16,000 bits apart keep the small build's older slot from being pulled in.
channel density=2.0 snr=24 jitter=2% gap=16000 wedge=16000 seed=249
reg 0x05c=1
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=4 lba=49000
