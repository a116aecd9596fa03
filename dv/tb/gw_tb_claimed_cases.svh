// Errors on claimed ways and error floods

  task test_tag_claimed();
  endtask

  task test_io_poison_evict();
  endtask

  task test_timeout_flood();
  endtask
