// Tests of the attached build

string attach_test_names[] = '{"smoke_attached"};

// Our names join the list that the test selection checks
initial begin
  automatic int first = test_names.size();
  test_names = new[first + attach_test_names.size()] (test_names);
  foreach (attach_test_names[i]) test_names[first+i] = attach_test_names[i];
end
