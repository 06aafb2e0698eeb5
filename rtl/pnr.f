+define+BNP_PNR
-f rtl/full.f
