[tasks]
pins
reach

[options]
pins: mode bmc
pins: depth 24
reach: mode cover
reach: depth 20

[engines]
pins: abc bmc3
reach: smtbmc boolector

[script]
read_slang --top plsel_pin_harness @FILES@
prep -top plsel_pin_harness
