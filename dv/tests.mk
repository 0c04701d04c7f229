# NAME holds no dot. A run passes when the simulator exits 0 and the testbench printed a
# line starting "TEST PASSED". On failure it prints "TEST FAILED: reason" and calls $fatal.
# Top level: one file list per case folder of dv/tests/cases/top, under dv/top/tests
$(call add_test,ram,tb_ram,dv/unit/ram/tb_ram.f,1 2 3)
$(call add_test,regs,tb_regs,dv/unit/regs/tb_regs.f,1 2 3)
$(call add_test,qr,tb_qr,dv/unit/qr/tb_qr.f,1 2 3)
$(call add_test,chyp,tb_chyp,dv/unit/chyp/tb_chyp.f,1 2 3)
