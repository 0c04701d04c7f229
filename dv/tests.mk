# Registered tests, one line each: $(call add_test,NAME,TOP,FILE_LIST,SEEDS)
# NAME holds no dot. A run passes when the simulator exits 0 and the testbench printed a
# line starting "TEST PASSED". On failure it prints "TEST FAILED: reason" and calls $fatal.
$(call add_test,ram,tb_ram,dv/unit/ram/tb_ram.f,1 2 3)
$(call add_test,regs,tb_regs,dv/unit/regs/tb_regs.f,1 2 3)
