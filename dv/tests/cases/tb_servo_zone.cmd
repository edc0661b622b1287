# Servo wedges read in zones at the ends of the legal ratios. The wedge
# format is fixed in samples, so its pulses are twice as wide in samples at
# ratio 0.5 as at ratio 0.99. A one-sector write before each group sets the
# rate at which the model reads the wedges.
channel density=2.0 snr=24 jitter=2% seed=213
zone 3 ratio=0.5 target=gpr3 budget=1 freeze=1
zone 5 ratio=0.99 target=gpr3 budget=1 freeze=1
write zone=3 count=1 lba=24000
servo wedge=1400 track=31 pos=-0.15
servo wedge=1401 track=32 pos=0
servo wedge=1402 track=33 pos=0.15
write zone=5 count=1 lba=24100
servo wedge=1403 track=34 pos=-0.15
servo wedge=1404 track=35 pos=0
servo wedge=1405 track=36 pos=0.15
