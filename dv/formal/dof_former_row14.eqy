# Mutant row 14 equivalence
# The record former is compared with a copy that carries row 14 of the mutant table, planted
# when the proof runs. Each net keeps its bits in one partition, which keeps the partition count
# near 160. The sby strategy proves each partition by induction. The sat strategy is not used
# because it passes the inverted stage valid of row 13 as equivalent.

[gold]
tcl dv/formal/dof_mutant_read.tcl 14 gold dof_former_equiv dv/formal/dof_former_equiv.sv
prep -top dof_former_equiv

[gate]
tcl dv/formal/dof_mutant_read.tcl 14 gate dof_former_equiv dv/formal/dof_former_equiv.sv
prep -top dof_former_equiv

[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc yices
