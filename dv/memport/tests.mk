# The bench's main sequence becomes one coroutine that the C++ compiler takes many minutes to
# optimize, so it is compiled without optimization
tb_memport_VERILATOR_FLAGS := -CFLAGS -O0

MEMPORT_FILES := rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_sim_macros.f rtl/mzp_memport.f dv/memport/tb_memport.f

TESTS += memport_order
memport_order_TOP      := tb_memport
memport_order_FILES    := $(MEMPORT_FILES)
memport_order_PLUSARGS := +test=order
memport_order_SEEDS    := 1 2
memport_order_DUT      := mzp_memport

TESTS += memport_stall
memport_stall_TOP      := tb_memport
memport_stall_FILES    := $(MEMPORT_FILES)
memport_stall_PLUSARGS := +test=stall
memport_stall_SEEDS    := 1 2
memport_stall_DUT      := mzp_memport

TESTS += memport_errors
memport_errors_TOP      := tb_memport
memport_errors_FILES    := $(MEMPORT_FILES)
memport_errors_PLUSARGS := +test=errors
memport_errors_SEEDS    := 1 2
memport_errors_DUT      := mzp_memport

TESTS += memport_reset
memport_reset_TOP      := tb_memport
memport_reset_FILES    := $(MEMPORT_FILES)
memport_reset_PLUSARGS := +test=reset
memport_reset_SEEDS    := 1 2
memport_reset_DUT      := mzp_memport

TESTS += memport_throughput
memport_throughput_TOP      := tb_memport
memport_throughput_FILES    := $(MEMPORT_FILES)
memport_throughput_PLUSARGS := +test=throughput
memport_throughput_SEEDS    := 1
memport_throughput_DUT      := mzp_memport
