#pragma once

#include "Vsl_px_dut.h"

// The campaign model is built under the prefix Vsl_px_dut, and this class
// takes the name that the top-level harness includes and drives. Every eval
// of the unchanged harness then passes the recorder first. eval() is not
// virtual, which is fine because the harness only calls it through a
// Vsl_px_top.
class Vsl_px_top;
void px_fi_created(Vsl_px_top& top);
void px_fi_before_eval(Vsl_px_top& top);

class Vsl_px_top : public Vsl_px_dut {
 public:
  Vsl_px_top(VerilatedContext* context, const char* name) : Vsl_px_dut(context, name) { px_fi_created(*this); }

  void eval() {
    px_fi_before_eval(*this);
    Vsl_px_dut::eval();
  }
};
