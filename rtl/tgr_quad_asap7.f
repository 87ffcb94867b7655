+define+TGR_ASAP7
-f rtl/tgr_quad.f
