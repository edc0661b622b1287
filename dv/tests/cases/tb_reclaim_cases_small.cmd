# Whole sectors read right after sectors cut short, placed to the cycle. The
# three slots a cut sector leaves held must not make the next whole sector an
# overrun sector. Cycles are counted from the first gate's rise.
#  - Reads of one sector taken at once, the first 58 cycles before its gate:
#    a whole sector (gate 0 to 9,356), a sector cut at preamble bit 38 with
#    its gate 45 bits ahead of the preamble (9,364 to 9,383) and a whole
#    sector from 9,404.
#  - A whole sector, a sector cut at data bit 1,140 and a whole sector 112
#    cycles after that fall.
#  - Three sectors cut in their preambles (gates high 25, 13 and 39 cycles,
#    rising 154 and 15 cycles after the fall before), then a whole sector 8
#    cycles after the last fall.
#  - At ratio 0.5, a whole sector, a cut sector and a whole sector 1,000
#    cycles after the fall.
channel density=2.0 snr=30 jitter=1% seed=811 data=811
zone 5 ratio=0.99 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
zone 6 ratio=0.5 target=gpr3 budget=2 freeze=1 seed0=-0.0532,0.1156,-0.4574,0.5011,0.6616,-0.1714,-0.0795,0.0035,-0.0128,-0.0057,-0.0003,-0.0091
channel lead=45
cut sequence=once zone=5 lba=9000 take=58 offset=200 plan=whole,pre38@8,whole@21
channel lead=32
cut sequence=each zone=5 lba=9100 take=6 plan=whole,data1140@8/6,whole@112/10
cut sequence=each zone=5 lba=9200 take=5 plan=pre67,pre19@154/10,pre122@15/8,whole@8/4
cut sequence=each zone=6 lba=9300 take=8 plan=whole,pre64@8/5,whole@1000/7
