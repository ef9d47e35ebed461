rtl/cfec_pkg.sv
rtl/cfec_sorter.sv
rtl/cfec_leaf_order.sv
rtl/cfec_metric_sum.sv
rtl/cfec_metric.sv
dv/units/metric/tb.sv
