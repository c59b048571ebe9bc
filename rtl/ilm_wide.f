+define+ILM_CFG_WIDE
-f rtl/ilm_ref.f
