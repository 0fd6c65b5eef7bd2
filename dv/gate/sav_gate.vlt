`verilator_config

// units verilated one at a time
hier_block -module "sav_bpu$sav_top.u_bpu"
hier_block -module "sav_csr$sav_top.u_csr"
hier_block -module "sav_fetch$sav_top.u_fetch"
hier_block -module "sav_ftq$sav_top.u_ftq"
hier_block -module "sav_pfe$sav_top.u_pfe"
hier_block -module "sav_xlate_arb$sav_top.u_xlate_arb"
hier_block -module "sav_icache_arrays$sav_top.u_icache.u_arrays"
hier_block -module "sav_icache_fetchq$sav_top.u_icache.u_fetchq"
hier_block -module "sav_icache_fill$sav_top.u_icache.u_fill"
hier_block -module "sav_icache_lookup$sav_top.u_icache.u_lookup"
hier_block -module "sav_icache_mshr$sav_top.u_icache.u_mshr"
hier_block -module "sav_icache_pb$sav_top.u_icache.u_pb"
hier_block -module "sav_icache_walk$sav_top.u_icache.u_walk"
