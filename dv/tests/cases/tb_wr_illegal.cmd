# Illegal writes take their fragments and discard their data, and the legal
# commands after them run normally. The outcomes below follow the rules for
# illegal commands.
channel density=2.0 snr=30 jitter=1% seed=207 data=207
zone 14 ratio=0.9375 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
write zone=14 count=2 split=1@5000 lba=27000
write zone=14 count=2 lba=27100
write zone=3 count=1 lba=27200
write zone=14 count=1 split=1@1874 lba=27300
write zone=14 count=2 split=0@600 lba=27400
read zone=14 count=2 lba=27100
read zone=14 count=2 split=0@600 lba=27400
expect lba=27000 ok=0 flags=0x040
expect lba=27001 ok=0 flags=0x040
expect lba=27200 ok=0 flags=0x040
expect lba=27300 ok=0 flags=0x040
