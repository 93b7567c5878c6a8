# tpz_rmd unit testbench

$(eval $(call unit_tb_rules,rmd,RMD))
