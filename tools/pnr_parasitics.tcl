# Estimates foretell the final extraction from the platform's rules, so that hold and setup repair
# see the wires as they will be extracted. The rules stay in force under the platform's setRC.tcl.
set_extraction_rules_file -flow $::env(PLATFORM_DIR)/rcx_patterns.rules
source $::env(PLATFORM_DIR)/setRC.tcl
