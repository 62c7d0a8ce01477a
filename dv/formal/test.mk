# FORMAL
# Each line of the report is one proof or one set of reachability covers.
.PHONY: formal
formal:
	dv/formal/run.sh $(BUILD)/formal
