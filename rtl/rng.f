rtl/rng/sfu_rng_add.v
rtl/rng/sfu_rng_mac.v
rtl/rng/sfu_rng.v
