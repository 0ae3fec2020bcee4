.PHONY: formal-m26

formal-m26:
	dv/formal/m26_prove $(BUILD)/formal/m26
