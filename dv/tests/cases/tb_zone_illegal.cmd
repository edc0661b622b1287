# A read of zone 15 waits in the queue behind an active read of zone 14 when
# zone 15 is written again with a budget of zero, which makes the entry not
# valid. Illegality is decided at dispatch, so both sectors of the queued
# read report failed with the illegal flag and zero data beats, and its
# samples are discarded on zone 14's entry, which the zone port keeps. The
# read of zone 14 sent after the write decodes normally.
channel density=2.0 snr=24 jitter=2% seed=245
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 15 ratio=0.9375 target=gpr2 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=2 lba=45000
read zone=15 count=2 lba=45100
wait cycles=2000
zone 15 ratio=0.9375 target=gpr2 budget=0 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091 queued=1
read zone=14 count=1 lba=45200
expect lba=45100 ok=0 flags=0x040 iter=0
expect lba=45101 ok=0 flags=0x040 iter=0
