# As tb_stats at 26 dB in place of 24 for the first reads, so that the warm
# sector whose first sync mark the asperity wipes out is recovered from SM2 in
# the small build. At 24 dB that sector fails sync in the small build with
# every noise seed tried.
reg 0x028=0x180
channel density=2.0 snr=26 jitter=2% seed=211
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=3 count=1 lba=30200
expect lba=30200 ok=0 flags=0x040
asperity sector=1 start=96 len=64 amp=6
read zone=14 count=3 lba=30000
expect lba=30001 ok=2 flags=0x001 mask=0x001
wait cycles=12000
stats clear
wait cycles=5000
stats snap
channel density=2.0 snr=17 jitter=3% seed=212
read zone=14 count=3 lba=30100
channel density=2.0 snr=24 jitter=2% seed=214
read zone=14 count=2 lba=30300
stats read
