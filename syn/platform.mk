# prints a variable of the layout configuration as the flow sees it, for example the Liberty files of a corner
PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
DESIGN_CONFIG = $(CURDIR)/syn/config.mk

include $(DESIGN_CONFIG)
include $(PLATFORM_DIR)/config.mk

print-%:
	@echo $($*)
