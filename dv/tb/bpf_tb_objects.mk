# Object settings of the top-level testbench, read by its Verilator makefile after its own

# The first C++ file of the testbench class holds the initial process, one coroutine of about
# 140,000 lines with every test inlined. At -Os this one file took over 15 minutes of CPU time and
# set the length of the whole build, and at -O0 it takes about one minute. The tests spend their
# time in the design, not in this process, so they run as fast as before. The precompiled header
# is made at -Os and gcc rejects it here, so this object includes the plain header.
$(VM_PREFIX)_bpf_tb__0.o: OPT_FAST = -O0
$(VM_PREFIX)_bpf_tb__0.o: VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h
