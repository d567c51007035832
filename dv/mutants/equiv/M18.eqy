[gold]
read_verilog -I{include} {gold}
prep -top kvr_enum_entropy

[gate]
read_verilog -I{include} {gate}
prep -top kvr_enum_entropy

[strategy sby]
use sby
depth 5
engine smtbmc yices

# The loop index is a procedural variable with no hardware behind it.
[match kvr_enum_entropy]
gold-nomatch phase
gate-nomatch phase
