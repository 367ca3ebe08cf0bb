--top-module tb_sort
--x-initial unique
--x-assign unique
rtl/nb_pkg.sv
rtl/nb_sort.sv
dv/unit/sort/tb_sort.sv
