+define+DHN_POINTER_BUILD
-f rtl/dhn_full.f
