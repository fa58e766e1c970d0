#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

// TRACE FILES
#define TRACE_SLOTS 8
#define LINE_CHARS 256

static gzFile traces[TRACE_SLOTS];
static long trace_line[TRACE_SLOTS];

int apf_trace_open(const char *path) {
  for (int handle = 0; handle < TRACE_SLOTS; handle++) {
    if (traces[handle] == NULL) {
      traces[handle] = gzopen(path, "rb");
      if (traces[handle] == NULL) return -1;
      trace_line[handle] = 0;
      return handle;
    }
  }
  return -1;
}

void apf_trace_close(int handle) {
  if (handle < 0 || handle >= TRACE_SLOTS || traces[handle] == NULL) return;
  gzclose(traces[handle]);
  traces[handle] = NULL;
}

long apf_trace_line_number(int handle) {
  if (handle < 0 || handle >= TRACE_SLOTS) return -1;
  return trace_line[handle];
}

// Returns 1 for a record, 0 at the end of the file and -1 for a line that does not parse.
// kind is 0 for N (count set) and 1 for L (pc, vaddr, dep set).
int apf_trace_next(int handle, int *kind, int *count, uint64_t *pc, uint64_t *vaddr, int *dep) {
  char text[LINE_CHARS];
  if (handle < 0 || handle >= TRACE_SLOTS || traces[handle] == NULL) return -1;

  for (;;) {
    if (gzgets(traces[handle], text, sizeof text) == NULL) {
      int error = 0;
      gzerror(traces[handle], &error);
      return (error == Z_OK || error == Z_STREAM_END) && gzeof(traces[handle]) ? 0 : -1;
    }
    trace_line[handle]++;
    size_t length = strlen(text);
    if (length == sizeof text - 1 && text[length - 1] != '\n') return -1;
    if (text[0] == '#' || text[0] == '\n') continue;

    unsigned long long a, b;
    int n, extra;
    char tail;
    if (text[0] == 'N') {
      if (sscanf(text, "N %d %c", &n, &tail) != 1 || n < 1) return -1;
      *kind = 0;
      *count = n;
      return 1;
    }
    if (text[0] == 'L') {
      if (sscanf(text, "L %llx %llx %d %c", &a, &b, &extra, &tail) != 3 || extra < 0) return -1;
      *kind = 1;
      *pc = a;
      *vaddr = b;
      *dep = extra;
      return 1;
    }
    return -1;
  }
}

#ifdef __cplusplus
}
#endif
