# -----------------------------------------------------------------------------
# M020.eqy
# Mutant M020 against the HTID table as shipped
# -----------------------------------------------------------------------------

# The gate is the mutated copy that equiv.sh writes under build/mutants/equiv

[gold]
read_slang --top lhn_port_htid_table rtl/pkg/lhn_pkg.sv rtl/port/lhn_port_htid_table.sv
prep -top lhn_port_htid_table

[gate]
read_slang --top lhn_port_htid_table rtl/pkg/lhn_pkg.sv build/mutants/equiv/M020/rtl/port/lhn_port_htid_table.sv
prep -top lhn_port_htid_table

[strategy sat]
use sat
depth 1
