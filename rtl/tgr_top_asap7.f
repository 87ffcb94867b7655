+define+TGR_ASAP7
-f rtl/tgr_top.f
