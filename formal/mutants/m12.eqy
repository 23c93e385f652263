[gold]
read_slang -DSYNTHESIS gold/cbd_pkg.sv gold/cbd_tables_pkg.sv gold/cbd_divider.sv gold/cbd_cordic.sv gold/cbd_carrier_estimate.sv gold/cbd_carrier.sv --top cbd_carrier
prep -top cbd_carrier

[gate]
read_slang -DSYNTHESIS gate/cbd_pkg.sv gate/cbd_tables_pkg.sv gate/cbd_divider.sv gate/cbd_cordic.sv gate/cbd_carrier_estimate.sv gate/cbd_carrier.sv --top cbd_carrier
prep -top cbd_carrier

[strategy sat]
use sat
depth 5
