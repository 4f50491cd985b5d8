/* ============================================================================
 * tb_tx_ports.c : top-level port list against the specification
 * ============================================================================ */

#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define TOP_SOURCE "rtl/tx/gdc_tx_top.sv"
#define MAX_PORTS  64
#define NAME_SIZE  64

typedef struct {
  char name[NAME_SIZE];
  char direction[8];
  int  width;
} port_t;

static const port_t specification[] = {
#define PORT(name, direction, width) {name, direction, width},
#include "expected.inc"
#undef PORT
};

static port_t design[MAX_PORTS];
static int    design_ports;

/* One port a line, as in "input  logic [127:0] s_axis_tdata," */
static int read_design(void)
{
  FILE *source = fopen(TOP_SOURCE, "r");
  char  line[512];
  int   in_header = 0;

  if (source == NULL) {
    printf("ERROR %s cannot be read\n", TOP_SOURCE);
    return 0;
  }
  while (fgets(line, sizeof line, source) != NULL) {
    char *text = line;
    char  direction[8];
    char  name[NAME_SIZE];
    int   high = 0;
    int   low = 0;
    port_t *port;

    while (isspace((unsigned char)*text)) {
      text++;
    }
    if (strncmp(text, "module gdc_tx_top", 17) == 0) {
      in_header = 1;
      continue;
    }
    if (!in_header) {
      continue;
    }
    if (strncmp(text, ");", 2) == 0) {
      break;
    }
    if (sscanf(text, "%7s logic [%d:%d] %63[A-Za-z0-9_]", direction, &high, &low, name) == 4) {
      high = high - low + 1;
    } else if (sscanf(text, "%7s logic %63[A-Za-z0-9_]", direction, name) == 2) {
      high = 1;
    } else {
      continue;
    }
    if (design_ports == MAX_PORTS) {
      printf("ERROR more than %d ports\n", MAX_PORTS);
      break;
    }
    port = &design[design_ports++];
    snprintf(port->name, sizeof port->name, "%s", name);
    snprintf(port->direction, sizeof port->direction, "%s", direction);
    port->width = high;
  }
  fclose(source);
  return 1;
}

int main(int argc, char **argv)
{
  const char *test = "";
  const int   expected = (int)(sizeof specification / sizeof specification[0]);
  int         failed = 0;
  int         index;

  for (index = 1; index < argc; index++) {
    if (strncmp(argv[index], "+test=", 6) == 0) {
      test = argv[index] + 6;
    }
  }

  if (!read_design()) {
    failed++;
  }
  if (design_ports != expected) {
    printf("ERROR %d ports in the design, %d in the specification\n", design_ports, expected);
    failed++;
  }

  /* Same names, order, directions and widths */
  for (index = 0; index < expected && index < design_ports; index++) {
    const port_t *want = &specification[index];
    const port_t *have = &design[index];
    if (strcmp(want->name, have->name) != 0 || strcmp(want->direction, have->direction) != 0
        || want->width != have->width) {
      printf("ERROR port %d is %s %s [%d], the specification gives %s %s [%d]\n", index,
             have->direction, have->name, have->width, want->direction, want->name,
             want->width);
      failed++;
    }
  }

  printf("%d ports checked, %d differ\n", expected, failed);
  if (failed || expected == 0) {
    printf("TEST FAILED %s\n", test);
    return 1;
  }
  printf("TEST PASSED %s\n", test);
  return 0;
}
