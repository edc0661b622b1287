# Illegal reads take their fragments and leave later reads aligned. The
# outcomes below follow the rules for illegal commands.
channel density=2.0 snr=24 jitter=2% seed=108
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
read zone=14 count=2 split=1@5000 lba=9000
read zone=14 count=2 lba=9100
read zone=3 count=1 lba=9200
read zone=14 count=1 split=0@255 lba=9300
read zone=14 count=2 lba=9400
stats read
expect lba=9000 ok=0 flags=0x040
expect lba=9001 ok=0 flags=0x040
expect lba=9100 ok=1 flags=0x000
expect lba=9101 ok=1 flags=0x000
expect lba=9200 ok=0 flags=0x040
expect lba=9300 ok=0 flags=0x040
expect lba=9400 ok=1 flags=0x000
expect lba=9401 ok=1 flags=0x000
