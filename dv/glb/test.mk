# Full size and the four-bank layout configuration
$(eval $(call BZ_VL_TEST,glb_banks32,tb_bz_glb,dv/glb/glb.f,,-GGLB_BANKS=32))
$(eval $(call BZ_VL_TEST,glb_banks4,tb_bz_glb,dv/glb/glb.f,+seed=5,-GGLB_BANKS=4))
