TESTS += oseg_random
oseg_random_TOP      := tb_oseg
oseg_random_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_random_PLUSARGS := +test=random
oseg_random_SEEDS    := 1 2
oseg_random_DUT      := mzp_oseg

TESTS += oseg_rate
oseg_rate_TOP      := tb_oseg
oseg_rate_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_rate_PLUSARGS := +test=rate
oseg_rate_SEEDS    := 1
oseg_rate_DUT      := mzp_oseg

TESTS += oseg_park
oseg_park_TOP      := tb_oseg
oseg_park_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_park_PLUSARGS := +test=park
oseg_park_SEEDS    := 1 2
oseg_park_DUT      := mzp_oseg

TESTS += oseg_pack
oseg_pack_TOP      := tb_oseg
oseg_pack_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_pack_PLUSARGS := +test=pack
oseg_pack_SEEDS    := 1
oseg_pack_DUT      := mzp_oseg

TESTS += oseg_reset
oseg_reset_TOP      := tb_oseg
oseg_reset_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_reset_PLUSARGS := +test=reset
oseg_reset_SEEDS    := 1 2
oseg_reset_DUT      := mzp_oseg

TESTS += oseg_ecc
oseg_ecc_TOP      := tb_oseg
oseg_ecc_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_ecc_PLUSARGS := +test=ecc
oseg_ecc_SEEDS    := 1
oseg_ecc_DUT      := mzp_oseg

TESTS += oseg_fabrate
oseg_fabrate_TOP      := tb_oseg
oseg_fabrate_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_fabrate_PLUSARGS := +test=fabrate
oseg_fabrate_SEEDS    := 1
oseg_fabrate_DUT      := mzp_oseg

TESTS += oseg_fabcells
oseg_fabcells_TOP      := tb_oseg
oseg_fabcells_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_fabcells_PLUSARGS := +test=fabcells
oseg_fabcells_SEEDS    := 1
oseg_fabcells_DUT      := mzp_oseg

TESTS += oseg_fabone
oseg_fabone_TOP      := tb_oseg
oseg_fabone_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_fabone_PLUSARGS := +test=fabone
oseg_fabone_SEEDS    := 1
oseg_fabone_DUT      := mzp_oseg

TESTS += oseg_fabfour
oseg_fabfour_TOP      := tb_oseg
oseg_fabfour_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_fabfour_PLUSARGS := +test=fabfour
oseg_fabfour_SEEDS    := 1
oseg_fabfour_DUT      := mzp_oseg

TESTS += oseg_lost
oseg_lost_TOP      := tb_oseg
oseg_lost_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_lost_PLUSARGS := +test=lost
oseg_lost_SEEDS    := 1 2
oseg_lost_DUT      := mzp_oseg

TESTS += oseg_schedblock
oseg_schedblock_TOP      := tb_oseg
oseg_schedblock_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_schedblock_PLUSARGS := +test=schedblock
oseg_schedblock_SEEDS    := 1 2
oseg_schedblock_DUT      := mzp_oseg

TESTS += oseg_schedrepark
oseg_schedrepark_TOP      := tb_oseg
oseg_schedrepark_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_schedrepark_PLUSARGS := +test=schedrepark
oseg_schedrepark_SEEDS    := 1 2
oseg_schedrepark_DUT      := mzp_oseg

TESTS += oseg_schedspec
oseg_schedspec_TOP      := tb_oseg
oseg_schedspec_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_schedspec_PLUSARGS := +test=schedspec
oseg_schedspec_SEEDS    := 1 2
oseg_schedspec_DUT      := mzp_oseg

TESTS += oseg_schedclose
oseg_schedclose_TOP      := tb_oseg
oseg_schedclose_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_schedclose_PLUSARGS := +test=schedclose
oseg_schedclose_SEEDS    := 1
oseg_schedclose_DUT      := mzp_oseg

TESTS += oseg_schedpark
oseg_schedpark_TOP      := tb_oseg
oseg_schedpark_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_schedpark_PLUSARGS := +test=schedpark
oseg_schedpark_SEEDS    := 1 2
oseg_schedpark_DUT      := mzp_oseg

TESTS += oseg_parkdram
oseg_parkdram_TOP      := tb_oseg
oseg_parkdram_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_parkdram_PLUSARGS := +test=parkdram
oseg_parkdram_SEEDS    := 1 2 3
oseg_parkdram_DUT      := mzp_oseg

TESTS += oseg_ctrlkeep
oseg_ctrlkeep_TOP      := tb_oseg
oseg_ctrlkeep_FILES    := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_fabsched.f rtl/mzp_oseg.f dv/oseg/tb_oseg.f
oseg_ctrlkeep_PLUSARGS := +test=ctrlkeep
oseg_ctrlkeep_SEEDS    := 1 2
