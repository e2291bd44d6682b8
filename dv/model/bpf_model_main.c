// Standalone run of the model self-test
#include "bpf_model.h"

#include <stdio.h>

int main(void) {
  int failures = bpf_model_selftest();
  printf("%s model_selftest\n", failures ? "FAIL" : "PASS");
  return failures != 0;
}
