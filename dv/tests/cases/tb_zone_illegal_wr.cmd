# A write of zone 15 waits in the queue behind an active write of zone 14
# when zone 15 is written again with a budget of zero, which makes the entry
# not valid. Illegality is decided at dispatch, so the queued write still
# takes its three fragments and its 1,024 beats, drives no NRZ, and both of
# its sectors report failed with the illegal flag. The write of zone 14 sent
# after the zone write runs normally, and the legal sectors are read back.
channel density=2.0 snr=30 jitter=1% seed=248 data=248
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 15 ratio=0.9375 target=gpr2 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=14 count=2 lba=48000
write zone=15 count=2 split=0@1874 lba=48100
wait cycles=2000
zone 15 ratio=0.9375 target=gpr2 budget=0 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091 queued=1
write zone=14 count=1 lba=48200
read zone=14 count=2 lba=48000
read zone=14 count=1 lba=48200
expect lba=48100 ok=0 flags=0x040 iter=0
expect lba=48101 ok=0 flags=0x040 iter=0
