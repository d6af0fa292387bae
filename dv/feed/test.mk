# Random filter and ifmap passes, flush and reset in traffic, then the rate check
$(eval $(call BZ_VL_TEST,feed_random,tb_bz_feed,dv/feed/feed.f,,))
$(eval $(call BZ_VL_TEST,feed_random_s7,tb_bz_feed,dv/feed/feed.f,+seed=7,))
