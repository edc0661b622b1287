# A wedge interrupted by a reset of clk; its word must never come
channel density=2.0 snr=24 jitter=2% seed=208
servo wedge=1000 track=321 pos=0.1
servo wedge=1001 track=322 pos=0.2
