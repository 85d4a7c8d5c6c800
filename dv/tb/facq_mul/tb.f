// top: tb_itz_facq_mul
rtl/facq/itz_facq_mul.v
dv/tb/facq_mul/tb_itz_facq_mul.sv
