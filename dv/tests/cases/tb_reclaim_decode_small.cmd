# Groups of three sectors at ratio 0.5: a whole sector that waits for
# m_rdata, a sector cut 4,000 bits into its data, and a whole sector whose
# gate follows the fall by 1,000 to 4,000 cycles. The cut sector is still
# being decoded, in a decoder or an iterative pass, when the whole sector's
# capture starts. The whole sector is decoded, and the cut sector is
# released as overrun or truncated.
channel density=2.0 snr=30 jitter=1% seed=841 data=841
zone 6 ratio=0.5 target=gpr3 budget=3 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
gate drop sector=1 at=4200 next=1000
read zone=6 count=3 lba=11000
wait status
expect lba=11000 ok=1 flags=0x000
expect lba=11001 ok=0 flags=0x000 mask=0x000
expect lba=11002 ok=1 flags=0x000
gate drop sector=1 at=4200 next=1750
read zone=6 count=3 lba=11750
wait status
expect lba=11750 ok=1 flags=0x000
expect lba=11751 ok=0 flags=0x000 mask=0x000
expect lba=11752 ok=1 flags=0x000
gate drop sector=1 at=4200 next=2500
read zone=6 count=3 lba=12500
wait status
expect lba=12500 ok=1 flags=0x000
expect lba=12501 ok=0 flags=0x000 mask=0x000
expect lba=12502 ok=1 flags=0x000
gate drop sector=1 at=4200 next=3250
read zone=6 count=3 lba=13250
wait status
expect lba=13250 ok=1 flags=0x000
expect lba=13251 ok=0 flags=0x000 mask=0x000
expect lba=13252 ok=1 flags=0x000
gate drop sector=1 at=4200 next=4000
read zone=6 count=3 lba=14000
wait status
expect lba=14000 ok=1 flags=0x000
expect lba=14001 ok=0 flags=0x000 mask=0x000
expect lba=14002 ok=1 flags=0x000
