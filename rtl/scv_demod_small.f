+define+SCV_SMALL
-f rtl/scv_demod.f
