# The customer's command lines, exactly as typed
zone 14 ratio=0.9375 target=gpr3 budget=3
read zone=14 count=32 split=9@1874
write zone=14 count=32 split=9@1874
servo wedge=417
stats read
