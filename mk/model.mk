# Reference model targets
include dv/model/model.mk
