# Small build. As tb_sched_abort_small, with sector 1's read gate falling
# 1,500 bits earlier, so that its first decoder pass has started its
# write-out when hard sector 0's iterative pass ends. The preemption that
# then falls due is held off until the pass ends.
channel density=2.0 snr=24 jitter=2% gap=16000 wedge=16000 seed=130
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
burst sector=0 start=3000 len=4000 snr=12
gate drop sector=1 at=18500
burst sector=2 start=3000 len=4000 snr=12
read zone=14 count=4 lba=24000
