# Links the upset driver against the model that gl-build made for the harness test.
include Vsl_top.mk
VPATH += $(GL_DIR)

sl_gl_upset: sl_gl_upset.o sl_harness.o sl_model.o $(VK_GLOBAL_OBJS) $(VM_PREFIX)__ALL.a
	$(LINK) $(LDFLAGS) $^ $(LOADLIBES) $(LDLIBS) $(LIBS) -o $@
